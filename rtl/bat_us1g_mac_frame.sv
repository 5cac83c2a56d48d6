// 1G frame checks, FCS and MPCP parsing.
module bat_us1g_mac_frame
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input us1g_fec_byte_t [1:0] i_byte,
    input us1g_ctx_t            i_ctx,

    // Client bytes to the packer, from DA to the FCS
    output logic  [ 1:0] o_count,
    output logic  [15:0] o_data,   // earlier byte in [7:0]
    output logic         o_close,  // the frame ends in this cycle
    output logic         o_mpcp,   // EtherType 0x8808, from client byte 14 on
    output llid_t        o_link,
    output logic         o_disc,

    // Frame decision, 3 cycles after o_close
    output logic o_decide,
    output logic o_deliver,
    output logic o_err,
    input  logic i_fits,

    output us1g_out_t o_out1g,
    output logic      o_msg1g_valid,
    output mpcp_msg_t o_msg1g
);

  localparam int POS_W = 11;
  localparam int PRE_BYTES = PREAMBLE_BYTES - 1;  // preamble bytes 1 to 7
  localparam int HEAD_BYTES = 26;  // every MPCP field lies in the first 26 bytes
  localparam int PRE_LLID = 4;  // preamble byte 5 at position 4
  localparam int PRE_CRC8 = 6;
  localparam int TYPE_END = PRE_BYTES + 13;  // position of the EtherType's second byte

  // CRC-32 of the FCS, reflected, each byte from bit 0
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;  // register after a frame and its FCS

  // CONSTANT TABLES
  // Worked out at elaboration, so left out of line coverage
  /* verilator coverage_off */
  function automatic logic [31:0] crc_serial(input logic [31:0] crc, input logic [15:0] data,
                                             input int bits);
    logic [31:0] c;
    c = crc;
    for (int i = 0; i < bits; i++) c = (c >> 1) ^ ((c[0] ^ data[i]) ? CRC_POLY : 32'h0);
    return c;
  endfunction

  // Each register bit after one or two bytes is the parity of a fixed set of
  // register and data bits
  localparam int CRC_IN_W = 32 + 16;

  typedef logic [31:0][CRC_IN_W-1:0] crc_matrix_t;

  function automatic crc_matrix_t crc_matrix(input int bits);
    crc_matrix_t m;
    logic [31:0] column;
    for (int i = 0; i < CRC_IN_W; i++) begin
      if (i < 32) column = crc_serial(32'h1 << i, 16'h0, bits);
      else if (i - 32 < bits) column = crc_serial(32'h0, 16'h1 << (i - 32), bits);
      else column = '0;
      for (int j = 0; j < 32; j++) m[j][i] = column[j];
    end
    return m;
  endfunction

  /* verilator coverage_on */

  localparam crc_matrix_t CRC_MATRIX_1 = crc_matrix(8);
  localparam crc_matrix_t CRC_MATRIX_2 = crc_matrix(16);

  function automatic logic [31:0] crc_step(input crc_matrix_t m, input logic [31:0] crc,
                                           input logic [15:0] data);
    logic [31:0] c;
    for (int j = 0; j < 32; j++) c[j] = ^({data, crc} & m[j]);
    return c;
  endfunction

  // Big-endian fields of the frame head
  function automatic logic [15:0] head16(input logic [HEAD_BYTES-1:0][7:0] bytes, input int at);
    return {bytes[at], bytes[at+1]};
  endfunction

  function automatic logic [31:0] head32(input logic [HEAD_BYTES-1:0][7:0] bytes, input int at);
    return {bytes[at], bytes[at+1], bytes[at+2], bytes[at+3]};
  endfunction

  // INPUT REGISTER
  us1g_fec_byte_t [1:0] in_r;
  us1g_ctx_t in_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r <= '0;
    end else begin
      in_r <= i_byte;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_byte[0].valid && i_byte[0].first) in_ctx_r <= i_ctx;
  end

  // OPEN FRAME
  logic open_r;
  logic [POS_W-1:0] pos_r;  // bytes so far from preamble byte 1, at most 2,008
  logic [PRE_BYTES-1:0][7:0] pre_r;
  logic [HEAD_BYTES-1:0][7:0] head_r;
  logic [31:0] crc_r;
  logic bad_r;
  us1g_ctx_t ctx_r;

  logic open;
  logic [POS_W-1:0] pos;
  logic [PRE_BYTES-1:0][7:0] pre;
  logic [HEAD_BYTES-1:0][7:0] head;
  logic [31:0] crc_next;
  logic bad;
  us1g_ctx_t ctx;
  logic [1:0] feed;
  logic close;
  logic stray;  // a byte with no frame open
  logic type_mpcp;

  always_comb begin
    logic [31:0] crc_in;

    open = open_r;
    pos = pos_r;
    pre = pre_r;
    head = head_r;
    bad = bad_r;
    ctx = ctx_r;
    feed = '0;
    close = 1'b0;
    stray = 1'b0;
    crc_in = crc_r;

    if (in_r[0].valid && in_r[0].first) begin
      open = 1'b1;
      pos = '0;
      bad = 1'b0;
      ctx = in_ctx_r;
      crc_in = CRC_INIT;
    end

    for (int s = 0; s < 2; s++) begin
      stray = stray || (in_r[s].valid && !open);
      if (in_r[s].valid && open) begin
        for (int p = 1; p < PRE_BYTES; p++) begin
          if (pos == POS_W'(p)) pre[p] = in_r[s].data;
        end
        for (int p = 0; p < HEAD_BYTES; p++) begin
          if (pos == POS_W'(p + PRE_BYTES)) head[p] = in_r[s].data;
        end
        feed[s] = pos >= POS_W'(PRE_BYTES);
        pos = pos + 1'b1;
        if (in_r[s].last) begin
          close = 1'b1;
          bad   = in_r[s].bad;
          open  = 1'b0;
        end
      end
    end

    type_mpcp = pos > POS_W'(TYPE_END) && head16(head, 12) == ETHERTYPE_MPCP;

    // Slot 1 is fed only when slot 0 is, or when slot 0 held preamble byte 7
    case (feed)
      2'b11:   crc_next = crc_step(CRC_MATRIX_2, crc_in, {in_r[1].data, in_r[0].data});
      2'b10:   crc_next = crc_step(CRC_MATRIX_1, crc_in, {8'h00, in_r[1].data});
      2'b01:   crc_next = crc_step(CRC_MATRIX_1, crc_in, {8'h00, in_r[0].data});
      default: crc_next = crc_in;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      pos_r  <= '0;
      bad_r  <= 1'b0;
    end else begin
      open_r <= open;
      pos_r  <= pos;
      bad_r  <= bad;
    end
  end

  always_ff @(posedge i_clk) begin
    pre_r  <= pre;
    head_r <= head;
    crc_r  <= crc_next;
    ctx_r  <= ctx;
  end

  // PACKER FEED
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_count <= '0;
      o_close <= 1'b0;
      o_mpcp  <= 1'b0;
    end else begin
      o_count <= 2'(feed[0]) + 2'(feed[1]);
      o_close <= close;
      o_mpcp  <= type_mpcp;
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= feed[0] ? {in_r[1].data, in_r[0].data} : {8'h00, in_r[1].data};
    o_link <= ctx.llid;
    o_disc <= ctx.disc;
  end

  // CHECK STAGE
  // The state still holds the frame that closed, because the next frame's
  // first byte can reach it no sooner than the end of this cycle.
  logic ended_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= 1'b0;
    end else begin
      ended_r <= close;
    end
  end

  logic crc8_ok;
  logic llid_ok;
  logic fcs_ok;
  logic mpcp;
  logic known;
  mpcp_msg_t msg;

  always_comb begin
    logic [ 7:0] crc8;
    logic [15:0] llid_expected;
    logic [15:0] opcode;
    logic [ 4:0] past_tq;  // UI from the start's TQ boundary
    tq_t         arrival;

    crc8 = '0;
    for (int p = 1; p < PRE_CRC8; p++) crc8 = crc8_byte(crc8, pre_r[p]);
    crc8_ok = crc8 == pre_r[PRE_CRC8];

    llid_expected = ctx_r.disc ? LLID_BCAST : {8'h00, ctx_r.llid};
    llid_ok = {pre_r[PRE_LLID], pre_r[PRE_LLID+1]} == llid_expected;

    fcs_ok = crc_r == CRC_RESIDUE;
    opcode = head16(head_r, 14);
    mpcp = head16(head_r, 12) == ETHERTYPE_MPCP;
    known = opcode == OPC_REPORT || opcode == OPC_REG_REQ || opcode == OPC_REG_ACK;

    // Nine UI and fewer past a TQ round down
    past_tq = 5'(ctx_r.start.fifth) * 5'(UI_PER_FIFTH) + 5'(ctx_r.start.ui);
    arrival = ctx_r.start.tq + tq_t'(past_tq >= 5'(UI_PER_TQ / 2));

    msg = '0;
    msg.llid = ctx_r.llid;
    msg.disc = ctx_r.disc;
    msg.mac = {head32(head_r, 6), head16(head_r, 10)};
    msg.rtt = 16'(arrival - head32(head_r, 16));
    msg.rate_1g = 1'b1;
    if (opcode == OPC_REPORT) begin
      msg.kind   = MSG_REPORT;
      msg.report = head32(head_r, 22);
    end else if (opcode == OPC_REG_REQ) begin
      msg.kind    = MSG_REG_REQ;
      msg.flags   = head_r[20];
      msg.pending = head_r[21];
    end else begin
      msg.kind  = MSG_REG_ACK;
      msg.flags = head_r[20];
      msg.port  = head16(head_r, 21);
    end
  end

  logic check_r;
  logic check_crc8_ok_r;
  logic check_llid_ok_r;
  logic check_fcs_ok_r;
  logic check_mpcp_r;
  logic check_known_r;
  logic check_bad_r;
  mpcp_msg_t check_msg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= 1'b0;
    end else begin
      check_r <= ended_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ended_r) begin
      check_crc8_ok_r <= crc8_ok;
      check_llid_ok_r <= llid_ok;
      check_fcs_ok_r  <= fcs_ok;
      check_mpcp_r    <= mpcp;
      check_known_r   <= known;
      check_bad_r     <= bad_r;
      check_msg_r     <= msg;
    end
  end

  // DECISION
  us1g_reason_e reason;

  always_comb begin
    if (!check_crc8_ok_r) reason = OUT1G_CRC8;
    else if (!check_llid_ok_r) reason = OUT1G_LLID;
    else if (!check_fcs_ok_r) reason = OUT1G_FCS;
    else if (check_mpcp_r && (!check_known_r || check_bad_r)) reason = OUT1G_MPCP_DROP;
    else if (check_mpcp_r) reason = OUT1G_MPCP;
    else if (!i_fits) reason = OUT1G_OVERFLOW;
    else reason = OUT1G_CLIENT;
  end

  assign o_decide  = check_r;
  assign o_deliver = check_r && reason == OUT1G_CLIENT;
  assign o_err     = check_bad_r;

  logic out_valid_r;
  us1g_reason_e out_reason_r;
  llid_t out_llid_r;
  logic out_disc_r;
  logic out_marked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      o_msg1g_valid <= 1'b0;
    end else begin
      out_valid_r   <= check_r;
      o_msg1g_valid <= check_r && reason == OUT1G_MPCP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_r) begin
      out_reason_r <= reason;
      out_llid_r   <= check_msg_r.llid;
      out_disc_r   <= check_msg_r.disc;
      out_marked_r <= check_bad_r;
      o_msg1g      <= check_msg_r;
    end
  end

  assign o_out1g = '{
          valid: out_valid_r,
          reason: out_reason_r,
          llid: out_llid_r,
          disc: out_disc_r,
          marked: out_marked_r
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_byte[1].valid |-> i_byte[0].valid)
  else $error("bat_us1g_mac_frame: slot 1 valid without slot 0");

  a_first_in_slot0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_byte[1].valid && i_byte[1].first))
  else $error("bat_us1g_mac_frame: first byte in slot 1");

  a_one_frame_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_byte[0].valid && i_byte[0].last && i_byte[1].valid))
  else $error("bat_us1g_mac_frame: bytes of two frames in one cycle");

  a_no_stray_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stray)
  else $error("bat_us1g_mac_frame: byte outside a frame");

  a_no_reopen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_r[0].valid && in_r[0].first |-> !open_r)
  else $error("bat_us1g_mac_frame: frame opened before the last one closed");

  // The frame lengths that bat_us1g_fec lets through
  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close |-> pos >= POS_W'(FRAME_BYTES_MIN) && pos <= POS_W'(FRAME_MAX + PRE_BYTES))
  else $error("bat_us1g_mac_frame: frame of %0d bytes from preamble byte 1", pos);

  a_outcome_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r |=> !check_r [* 3])
  else $error("bat_us1g_mac_frame: frame decisions closer than four cycles");
`endif

endmodule
