// Upstream frame checks, FCS and MPCP parsing.
module bat_us_mac_frame
  import bat_pkg::*;
  import bat_us_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep_busy,

    input fblk_t      [SLOTS-1:0] i_blk,
    // The seed is not needed past the descrambler
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_tag_t             i_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    output pblk_t [SLOTS-1:0] o_pblk,

    output logic       o_msg_valid,
    output mpcp_msg_t  o_msg,
    input  logic       i_msg_ready,
    output logic       o_rpt_valid,
    output report_wr_t o_rpt,
    input  logic       i_rpt_ready,

    output logic [1:0] o_code_count,
    output logic       o_evt_crc8,
    output logic       o_evt_llid,
    output logic       o_evt_fcs,
    output logic       o_evt_mpcp,
    output logic       o_evt_mpcp_drop,

    output link_evt_t o_link_code,
    output link_evt_t o_link_outcome
);

  localparam int LEN_W = 12;
  localparam int HEAD_BYTES = 32;  // every MPCP field lies in the first 26 bytes
  localparam logic [LEN_W-1:0] LEN_MAX = '1;

  // CRC-32 of the FCS, reflected, bytes from byte 0, each from bit 0
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;  // register after a frame and its FCS

  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [63:0] data);
    logic [31:0] c;
    c = crc;
    for (int i = 0; i < 64; i++) c = (c >> 1) ^ ((c[0] ^ data[i]) ? CRC_POLY : 32'h0);
    return c;
  endfunction

  function automatic logic [31:0] crc_zeros(input logic [31:0] crc, input int bytes);
    logic [31:0] c;
    c = crc;
    for (int i = 0; i < 8 * bytes; i++) c = (c >> 1) ^ (c[0] ? CRC_POLY : 32'h0);
    return c;
  endfunction

  // Inverse of crc_zeros: the polynomial's top bit tells whether bit 0 was set
  function automatic logic [31:0] crc_unzeros(input logic [31:0] crc, input int bytes);
    logic [31:0] c;
    c = crc;
    for (int i = 0; i < 8 * bytes; i++) c = c[31] ? ((c ^ CRC_POLY) << 1) | 32'h1 : c << 1;
    return c;
  endfunction

  // Each bit of a block step is written as the parity of a fixed set of
  // register and data bits, taken from crc_word at elaboration. Synthesis
  // kept the 64-shift chain of crc_word deep, and two slots of it in a row
  // missed the clock.
  localparam int CRC_IN_W = 32 + 64;

  typedef logic [31:0][CRC_IN_W-1:0] crc_matrix_t;

  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t m;
    logic [31:0] column;
    for (int i = 0; i < CRC_IN_W; i++) begin
      if (i < 32) column = crc_word(32'h1 << i, 64'h0);
      else column = crc_word(32'h0, 64'h1 << (i - 32));
      for (int j = 0; j < 32; j++) m[j][i] = column[j];
    end
    return m;
  endfunction

  localparam crc_matrix_t CRC_MATRIX = crc_matrix();

  function automatic logic [31:0] crc_step(input logic [31:0] crc, input logic [63:0] data);
    logic [31:0] c;
    for (int j = 0; j < 32; j++) c[j] = ^({data, crc} & CRC_MATRIX[j]);
    return c;
  endfunction

  // A start at byte 4 feeds its first block with four leading zero bytes,
  // from the register that those zeros turn into the initial value. A
  // terminate block is padded with zeros after its bytes, so the residue to
  // compare moves on by the same zeros.
  localparam logic [31:0] CRC_INIT4 = crc_unzeros(CRC_INIT, 4);

  localparam logic [31:0] CRC_RESIDUE_PAD[BYTES_PER_BLK] = '{
      crc_zeros(CRC_RESIDUE, 8),
      crc_zeros(CRC_RESIDUE, 7),
      crc_zeros(CRC_RESIDUE, 6),
      crc_zeros(CRC_RESIDUE, 5),
      crc_zeros(CRC_RESIDUE, 4),
      crc_zeros(CRC_RESIDUE, 3),
      crc_zeros(CRC_RESIDUE, 2),
      crc_zeros(CRC_RESIDUE, 1)
  };

  // STATUS OF THE OPEN FRAME
  typedef struct packed {
    logic                       open;
    logic                       hdr;
    logic                       crc8_ok;
    logic                       llid_ok;
    logic                       bad;
    logic [31:0]                crc;
    logic [LEN_W-1:0]           len;
    logic [HEAD_BYTES-1:0][7:0] head;
  } fstat_t;

  typedef enum logic [2:0] {
    OUT_NONE,
    OUT_CODE,
    OUT_CRC8,
    OUT_LLID,
    OUT_FCS,
    OUT_MPCP,
    OUT_MPCP_DROP,
    OUT_CLIENT
  } outcome_e;

  function automatic logic [15:0] head16(input logic [HEAD_BYTES-1:0][7:0] head, input int at);
    return {head[at], head[at+1]};
  endfunction

  function automatic logic [31:0] head32(input logic [HEAD_BYTES-1:0][7:0] head, input int at);
    return {head[at], head[at+1], head[at+2], head[at+3]};
  endfunction

  fstat_t stat_r;
  fstat_t stat[SLOTS+1];
  pblk_t [SLOTS-1:0] pblk;
  logic [2:0] code_drops;  // a slot can fail two frames
  logic ended_valid;  // at most one frame per cycle ends other than on a coding error
  logic [HEAD_BYTES-1:0][7:0] ended;  // head bytes of the frame that ended
  logic ended_slot;
  logic [31:0] ended_crc;
  logic [2:0] ended_count;
  logic ended_crc8_ok;
  logic ended_llid_ok;
  logic ended_bad;

  always_comb begin
    fblk_t b;
    logic [31:0] crc_in;
    logic [63:0] crc_data;
    logic [31:0] crc_out;
    logic [LEN_W-1:0] len_out;
    logic [LEN_W:0] len_sum;

    stat[0] = stat_r;
    pblk = '0;
    code_drops = '0;
    ended_valid = 1'b0;
    ended = '0;
    ended_slot = 1'b0;
    ended_crc = '0;
    ended_count = '0;
    ended_crc8_ok = 1'b0;
    ended_llid_ok = 1'b0;
    ended_bad = 1'b0;

    for (int s = 0; s < SLOTS; s++) begin
      b = i_blk[s];
      stat[s+1] = stat[s];
      pblk[s].link = i_tag.llid;
      pblk[s].disc = i_tag.disc;

      if (b.kill && stat[s+1].open) begin
        code_drops = code_drops + 1'b1;
        stat[s+1].open = 1'b0;
        pblk[s].reset = 1'b1;
      end

      if (b.start) begin
        stat[s+1] = '0;
        stat[s+1].open = 1'b1;
        stat[s+1].crc = CRC_INIT;
        stat[s+1].bad = b.bad;
        pblk[s].reset = 1'b1;
      end else if (stat[s+1].open) begin
        stat[s+1].bad = stat[s+1].bad || b.bad;
      end

      if (b.hdr && stat[s+1].open) begin
        stat[s+1].hdr = 1'b1;
        stat[s+1].crc8_ok = b.crc8_ok;
        stat[s+1].llid_ok = b.llid_ok;
      end

      // Client bytes, FCS included
      crc_in   = b.first4 ? CRC_INIT4 : stat[s+1].crc;
      crc_data = b.first4 ? {b.data[31:0], 32'h0} : b.data;
      crc_out  = crc_step(crc_in, crc_data);
      len_sum  = {1'b0, stat[s+1].len} + (LEN_W + 1)'(b.count);
      len_out  = len_sum[LEN_W] ? LEN_MAX : len_sum[LEN_W-1:0];

      if (stat[s+1].open && (b.count != '0 || b.last)) begin
        for (int p = 0; p < HEAD_BYTES; p++) begin
          for (int i = 0; i < BYTES_PER_BLK; i++) begin
            if (i < int'(b.count) && int'(stat[s+1].len) + i == p) begin
              stat[s+1].head[p] = b.data[8*i+:8];
            end
          end
        end
        stat[s+1].crc = crc_out;
        stat[s+1].len = len_out;
        pblk[s].data  = b.data;
        pblk[s].count = b.count;
      end

      // Frame end, coding checks here and the others in the next cycle
      if (b.last && stat[s+1].open) begin
        pblk[s].close = 1'b1;
        pblk[s].err   = stat[s+1].bad;
        if (b.code_err || !stat[s+1].hdr || stat[s+1].len < LEN_W'(FRAME_MIN)
            || stat[s+1].len > LEN_W'(FRAME_MAX)) begin
          code_drops = code_drops + 1'b1;
        end else begin
          ended_valid = 1'b1;
          ended = stat[s+1].head;
          ended_slot = 1'(s);
          ended_crc = crc_out;
          ended_count = b.count[2:0];
          ended_crc8_ok = stat[s+1].crc8_ok;
          ended_llid_ok = stat[s+1].llid_ok;
          ended_bad = stat[s+1].bad;
        end
        stat[s+1].open = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r <= stat[SLOTS];
    end
  end

  // CHECK STAGE
  // The FCS compare, the outcome and the MPCP fields take one more cycle, so
  // the packer input waits with them.
  pblk_t [SLOTS-1:0] pblk_r;
  logic check_r;
  logic check_slot_r;
  logic [31:0] check_crc_r;
  logic [2:0] check_count_r;
  logic check_crc8_ok_r;
  logic check_llid_ok_r;
  logic check_bad_r;
  logic [HEAD_BYTES-1:0][7:0] ended_r;
  llid_t msg_llid_r;
  logic msg_disc_r;
  tq_t arrival_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pblk_r  <= '0;
      check_r <= 1'b0;
    end else begin
      pblk_r  <= pblk;
      check_r <= ended_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ended_valid) begin
      check_slot_r    <= ended_slot;
      check_crc_r     <= ended_crc;
      check_count_r   <= ended_count;
      check_crc8_ok_r <= ended_crc8_ok;
      check_llid_ok_r <= ended_llid_ok;
      check_bad_r     <= ended_bad;
      ended_r         <= ended;
      msg_llid_r      <= i_tag.llid;
      msg_disc_r      <= i_tag.disc;
      arrival_r       <= ltime_round(i_tag.bd_time);
    end
  end

  outcome_e outcome;

  always_comb begin
    logic fcs_ok;
    logic mpcp;
    logic [15:0] opcode;
    logic known;
    fcs_ok = check_crc_r == CRC_RESIDUE_PAD[check_count_r];
    mpcp   = head16(ended_r, 12) == ETHERTYPE_MPCP;
    opcode = head16(ended_r, 14);
    known  = opcode == OPC_REPORT || opcode == OPC_REG_REQ || opcode == OPC_REG_ACK;
    if (!check_r) outcome = OUT_NONE;
    else if (!check_crc8_ok_r) outcome = OUT_CRC8;
    else if (!check_llid_ok_r) outcome = OUT_LLID;
    else if (!fcs_ok) outcome = OUT_FCS;
    else if (mpcp && (!known || check_bad_r)) outcome = OUT_MPCP_DROP;
    else if (mpcp) outcome = OUT_MPCP;
    else outcome = OUT_CLIENT;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pblk <= '0;
    end else begin
      o_pblk <= pblk_r;
      o_pblk[check_slot_r].deliver <= outcome == OUT_CLIENT;
    end
  end

  // MPCP MESSAGE
  // Offered for one cycle and dropped if the control plane is not ready then
  logic offer_r;
  logic report_r;
  mpcp_msg_t msg;
  tq_t timestamp;

  assign timestamp = head32(ended_r, 16);

  always_comb begin
    logic [15:0] opcode;
    opcode = head16(ended_r, 14);
    msg = '0;
    msg.llid = msg_llid_r;
    msg.disc = msg_disc_r;
    msg.mac = {head32(ended_r, 6), head16(ended_r, 10)};
    msg.rtt = 16'(arrival_r - timestamp);
    if (opcode == OPC_REPORT) begin
      msg.kind   = MSG_REPORT;
      msg.report = head32(ended_r, 22);
    end else if (opcode == OPC_REG_REQ) begin
      msg.kind    = MSG_REG_REQ;
      msg.flags   = ended_r[20];
      msg.pending = ended_r[21];
    end else begin
      msg.kind  = MSG_REG_ACK;
      msg.flags = ended_r[20];
      msg.port  = head16(ended_r, 21);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r  <= 1'b0;
      report_r <= 1'b0;
      o_msg    <= '0;
    end else begin
      offer_r <= outcome == OUT_MPCP && !i_sweep_busy;
      if (outcome == OUT_MPCP) begin
        report_r <= msg.kind == MSG_REPORT;
        o_msg    <= msg;
      end
    end
  end

  assign o_msg_valid = offer_r;
  assign o_rpt_valid = offer_r && report_r;
  assign o_rpt = '{llid: o_msg.llid, bytes: o_msg.report};

  // EVENTS
  // Only coding errors can end more than one frame in a cycle, so they leave
  // as a count, with their link event.
  logic taken;

  assign taken = i_msg_ready && (!report_r || i_rpt_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_code_count    <= '0;
      o_evt_crc8      <= 1'b0;
      o_evt_llid      <= 1'b0;
      o_evt_fcs       <= 1'b0;
      o_evt_mpcp      <= 1'b0;
      o_evt_mpcp_drop <= 1'b0;
    end else begin
      o_code_count <= code_drops[1:0];
      o_evt_crc8 <= outcome == OUT_CRC8;
      o_evt_llid <= outcome == OUT_LLID;
      o_evt_fcs <= outcome == OUT_FCS;
      o_evt_mpcp <= offer_r && taken;
      o_evt_mpcp_drop <= outcome == OUT_MPCP_DROP || (outcome == OUT_MPCP && i_sweep_busy)
          || (offer_r && !taken);
    end
  end

  // PER-LINK EVENTS
  // Coding drops of one cycle belong to one burst and go out together. The
  // other outcomes of a frame are one or two cycles apart, and frames that
  // reach the checks are at least four cycles apart, so they share a lane.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_link_code    <= '0;
      o_link_outcome <= '0;
    end else begin
      o_link_code.valid  <= code_drops != '0 && !i_tag.disc;
      o_link_code.link   <= i_tag.llid;
      o_link_code.cnt    <= MIB_US_CODE_DROP;
      o_link_code.inc    <= code_drops;
      o_link_code.bytes  <= '0;
      o_link_code.marked <= 1'b0;

      o_link_outcome.inc    <= 3'd1;
      o_link_outcome.bytes  <= '0;
      o_link_outcome.marked <= 1'b0;
      if (offer_r) begin
        o_link_outcome.valid <= !o_msg.disc;
        o_link_outcome.link  <= o_msg.llid;
        if (!taken) o_link_outcome.cnt <= MIB_MPCP_DROP;
        else if (o_msg.kind == MSG_REPORT) o_link_outcome.cnt <= MIB_MPCP_REPORT;
        else if (o_msg.kind == MSG_REG_REQ) o_link_outcome.cnt <= MIB_MPCP_REG_REQ;
        else o_link_outcome.cnt <= MIB_MPCP_REG_ACK;
      end else begin
        o_link_outcome.valid <= !msg_disc_r && outcome != OUT_NONE && outcome != OUT_CLIENT
            && !(outcome == OUT_MPCP && !i_sweep_busy);
        o_link_outcome.link <= msg_llid_r;
        case (outcome)
          OUT_CRC8: o_link_outcome.cnt <= MIB_US_CRC8_DROP;
          OUT_LLID: o_link_outcome.cnt <= MIB_US_LLID_DROP;
          OUT_FCS:  o_link_outcome.cnt <= MIB_US_FCS_DROP;
          OUT_MPCP_DROP: begin
            o_link_outcome.cnt <= check_bad_r ? MIB_US_FEC_MARKED : MIB_MPCP_DROP;
          end
          default:  o_link_outcome.cnt <= MIB_MPCP_DROP;
        endcase
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_code_drops_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_drops <= 3'd3)
  else $error("bat_us_mac_frame: more than three coding drops in a cycle");

  a_mpcp_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_r |-> !(outcome == OUT_MPCP_DROP || outcome == OUT_MPCP))
  else $error("bat_us_mac_frame: MPCP frames closer than the offer");

  a_outcome_lane_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_r |-> outcome == OUT_NONE)
  else $error("bat_us_mac_frame: two frame outcomes for the per-link lane in one cycle");

  a_delivered_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pblk[0].deliver || o_pblk[1].deliver) |-> $past(
      outcome == OUT_CLIENT
  ))
  else $error("bat_us_mac_frame: delivery without a passing frame");
`endif

endmodule
