// Upstream descrambler, 64B/66B decode and frame delineation.
module bat_us_mac_rx
  import bat_pkg::*;
  import bat_us_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input fec_slot_t  [SLOTS-1:0] i_slot,
    input burst_tag_t             i_tag,

    output fblk_t      [SLOTS-1:0] o_blk,
    output burst_tag_t             o_tag
);

  typedef enum logic [2:0] {
    BT_DATA,
    BT_START0,  // start at byte 0
    BT_START4,  // start at byte 4
    BT_TERM,
    BT_IDLE,    // all control, idle or error
    BT_INVALID
  } btype_e;

  typedef struct packed {
    logic        valid;
    logic        burst_start;
    logic        burst_end;
    logic        bad;
    btype_e      btype;
    logic [2:0]  term_bytes;
    logic [63:0] payload;      // descrambled
  } dec_t;

  typedef enum logic [1:0] {
    FS_IDLE,
    FS_PREAMBLE,  // start at byte 4 seen, preamble bytes 4 to 7 still to come
    FS_FRAME
  } fstate_e;

  localparam logic [7:0] TYPE_IDLE = 8'h1E;
  localparam logic [7:0] TYPE_START0 = 8'h78;
  localparam logic [7:0] TYPE_START4 = 8'h33;
  localparam logic [6:0] CODE_IDLE = 7'h00;
  localparam logic [6:0] CODE_ERROR = 7'h1E;
  localparam logic [7:0] TERM_TYPE[BYTES_PER_BLK] = '{
      8'h87,
      8'h99,
      8'hAA,
      8'hB4,
      8'hCC,
      8'hD2,
      8'hE1,
      8'hFF
  };

  // Self-synchronising x^58 + x^39 + 1, state bit 0 the newest received bit
  function automatic logic [63:0] descramble(input logic [SCR_W-1:0] state,
                                             input logic [63:0] bits);
    logic [SCR_W+63:0] history;
    logic [63:0] plain;
    for (int j = 0; j < SCR_W; j++) history[j] = state[SCR_W-1-j];
    history[SCR_W+:64] = bits;
    for (int i = 0; i < 64; i++) plain[i] = bits[i] ^ history[i+SCR_W-39] ^ history[i];
    return plain;
  endfunction

  function automatic logic [SCR_W-1:0] scrambler_after(input logic [63:0] bits);
    logic [SCR_W-1:0] state;
    for (int k = 0; k < SCR_W; k++) state[k] = bits[63-k];
    return state;
  endfunction

  function automatic dec_t decode(input fec_slot_t slot, input logic [63:0] payload);
    dec_t d;
    logic all_control;
    logic [6:0] code;
    d.valid = slot.valid;
    d.burst_start = slot.burst_start;
    d.burst_end = slot.burst_end;
    d.bad = slot.bad;
    d.payload = payload;
    d.term_bytes = '0;
    d.btype = BT_INVALID;
    if (slot.blk[1:0] == SH_DATA) begin
      d.btype = BT_DATA;
    end else if (slot.blk[1:0] == SH_CTRL) begin
      all_control = 1'b1;
      for (int i = 0; i < BYTES_PER_BLK; i++) begin
        code = payload[8+7*i+:7];
        if (code != CODE_IDLE && code != CODE_ERROR) all_control = 1'b0;
      end
      if (payload[7:0] == TYPE_START0) d.btype = BT_START0;
      else if (payload[7:0] == TYPE_START4) d.btype = BT_START4;
      else if (payload[7:0] == TYPE_IDLE && all_control) d.btype = BT_IDLE;
      for (int k = 0; k < BYTES_PER_BLK; k++) begin
        if (payload[7:0] == TERM_TYPE[k]) begin
          d.btype = BT_TERM;
          d.term_bytes = 3'(k);
        end
      end
    end
    return d;
  endfunction

  // INPUT
  fec_slot_t [SLOTS-1:0] slot_r;
  burst_tag_t tag_in_r;
  logic burst_in;

  assign burst_in = (i_slot[0].valid && i_slot[0].burst_start)
      || (i_slot[1].valid && i_slot[1].burst_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r   <= '0;
      tag_in_r <= '0;
    end else begin
      slot_r <= i_slot;
      if (burst_in) tag_in_r <= i_tag;
    end
  end

  // DESCRAMBLE AND DECODE
  // The state after a block depends on that block alone, because a block is
  // longer than the register, so slot 1 never waits on slot 0's result.
  logic [SCR_W-1:0] scr_r;
  logic [SCR_W-1:0] scr_next;
  dec_t [SLOTS-1:0] dec;
  dec_t [SLOTS-1:0] dec_r;
  burst_tag_t tag_dec_r;
  logic burst_dec;

  always_comb begin
    logic [SCR_W-1:0] scr;
    scr = scr_r;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_r[s].valid && slot_r[s].burst_start) scr = tag_in_r.seed;
      dec[s] = decode(slot_r[s], descramble(scr, slot_r[s].blk[BLK_W-1:2]));
      if (slot_r[s].valid) scr = scrambler_after(slot_r[s].blk[BLK_W-1:2]);
    end
    scr_next = scr;
  end

  assign burst_dec = (slot_r[0].valid && slot_r[0].burst_start)
      || (slot_r[1].valid && slot_r[1].burst_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scr_r     <= '0;
      dec_r     <= '0;
      tag_dec_r <= '0;
    end else begin
      scr_r <= scr_next;
      dec_r <= dec;
      if (burst_dec) tag_dec_r <= tag_in_r;
    end
  end

  // DELINEATION
  fstate_e fstate_r;
  fstate_e fstate[SLOTS+1];
  logic [23:0] pre_r;  // preamble bytes 1 to 3 of a start at byte 4
  logic [23:0] pre[SLOTS+1];
  fblk_t [SLOTS-1:0] blk;
  logic [15:0] llid_expected;

  assign llid_expected = tag_dec_r.disc ? LLID_BCAST : {8'h00, tag_dec_r.llid};

  function automatic logic [7:0] byte_of(input logic [63:0] word, input int index);
    return word[8*index+:8];
  endfunction

  // Preamble bytes 2 to 7 in order: CRC-8 over 2 to 6 against 7, LLID in 5 and 6
  function automatic logic crc8_matches(input logic [47:0] bytes);
    logic [7:0] crc;
    crc = '0;
    for (int i = 0; i < 5; i++) crc = crc8_byte(crc, bytes[8*i+:8]);
    return crc == bytes[40+:8];
  endfunction

  always_comb begin
    dec_t d;
    logic [47:0] pre_bytes;
    fstate[0] = fstate_r;
    pre[0] = pre_r;
    for (int s = 0; s < SLOTS; s++) begin
      d = dec_r[s];
      fstate[s+1] = fstate[s];
      pre[s+1] = pre[s];
      blk[s] = '0;
      pre_bytes = '0;

      if (d.valid) begin
        if (d.burst_start && fstate[s+1] != FS_IDLE) begin
          blk[s].kill = 1'b1;
          fstate[s+1] = FS_IDLE;
        end

        case (d.btype)
          BT_START0: begin
            blk[s].kill = blk[s].kill || fstate[s+1] != FS_IDLE;
            blk[s].start = 1'b1;
            blk[s].hdr = 1'b1;
            pre_bytes = d.payload[63:16];
            fstate[s+1] = FS_FRAME;
          end
          BT_START4: begin
            blk[s].kill = blk[s].kill || fstate[s+1] != FS_IDLE;
            blk[s].start = 1'b1;
            pre[s+1] = d.payload[63:40];
            fstate[s+1] = FS_PREAMBLE;
          end
          BT_DATA: begin
            if (fstate[s+1] == FS_PREAMBLE) begin
              blk[s].hdr = 1'b1;
              blk[s].first4 = 1'b1;
              blk[s].data = {32'h0, d.payload[63:32]};
              blk[s].count = COUNT_W'(4);
              pre_bytes = {d.payload[31:0], pre[s+1][23:8]};
              fstate[s+1] = FS_FRAME;
            end else if (fstate[s+1] == FS_FRAME) begin
              blk[s].data  = d.payload;
              blk[s].count = COUNT_W'(BYTES_PER_BLK);
            end
          end
          BT_TERM: begin
            if (fstate[s+1] == FS_FRAME) begin
              for (int i = 0; i < BYTES_PER_BLK - 1; i++) begin
                if (i < int'(d.term_bytes)) blk[s].data[8*i+:8] = byte_of(d.payload, i + 1);
              end
              blk[s].count = COUNT_W'(d.term_bytes);
              blk[s].last  = 1'b1;
            end else if (fstate[s+1] == FS_PREAMBLE) begin
              blk[s].last = 1'b1;
              blk[s].code_err = 1'b1;
            end
            fstate[s+1] = FS_IDLE;
          end
          default: begin
            if (fstate[s+1] != FS_IDLE) begin
              blk[s].last = 1'b1;
              blk[s].code_err = 1'b1;
            end
            fstate[s+1] = FS_IDLE;
          end
        endcase

        blk[s].bad = d.bad && (blk[s].start || blk[s].count != '0 || blk[s].last
            || fstate[s+1] != FS_IDLE);

        if (d.burst_end && fstate[s+1] != FS_IDLE) begin
          blk[s].last = 1'b1;
          blk[s].code_err = 1'b1;
          fstate[s+1] = FS_IDLE;
        end

        if (blk[s].hdr) begin
          blk[s].crc8_ok = crc8_matches(pre_bytes);
          blk[s].llid_ok = {pre_bytes[24+:8], pre_bytes[32+:8]} == llid_expected;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fstate_r <= FS_IDLE;
      pre_r    <= '0;
      o_blk    <= '0;
      o_tag    <= '0;
    end else begin
      fstate_r <= fstate[SLOTS];
      pre_r    <= pre[SLOTS];
      o_blk    <= blk;
      if ((dec_r[0].valid && dec_r[0].burst_start) || (dec_r[1].valid && dec_r[1].burst_start)) begin
        o_tag <= tag_dec_r;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_burst_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot[0].valid && i_slot[1].valid && i_slot[1].burst_start))
  else $error("bat_us_mac_rx: burst starts in slot 1 behind a block in slot 0");

  a_start_opens_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk[0].hdr |-> o_blk[0].start || o_blk[0].first4)
  else $error("bat_us_mac_rx: preamble completes outside a start");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk[0].count <= COUNT_W'(BYTES_PER_BLK) && o_blk[1].count <= COUNT_W'(BYTES_PER_BLK))
  else $error("bat_us_mac_rx: more than eight bytes in a block");
`endif

endmodule
