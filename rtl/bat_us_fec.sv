// Upstream RS(255,223) decoder: two lanes, a delay RAM and corrections applied on the way out.
module bat_us_fec
  import bat_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  us_slot_t   [SLOTS-1:0] i_slot,
    input  burst_tag_t             i_tag,
    output fec_slot_t  [SLOTS-1:0] o_slot,
    output burst_tag_t             o_tag,
    output logic       [      4:0] o_sym_corr,
    output evt_vec_t               o_evt
);

  localparam int LANES = 2;
  localparam int INDEX_W = 5;
  localparam int SEQ_W = 2;
  localparam int DECIDE_CYCLES = 53;  // lane's first block pair to its verdict
  localparam int REUSE_CYCLES = 17;  // least spacing of a lane's first pairs
  // A codeword that starts in slot 1 takes its first pair a cycle after its
  // first block enters, so blocks wait one cycle longer than DECIDE_CYCLES.
  localparam int READ_CYCLES = DECIDE_CYCLES + 1;  // input register to RAM read data
  localparam int LATENCY = READ_CYCLES + 2;  // i_slot to o_slot
  localparam int STORE_CYCLES = 2;  // input register to RAM write
  localparam int DELAY_DEPTH = 64;
  localparam int ADDR_W = $clog2(DELAY_DEPTH);
  localparam int WORD_W = SLOTS * $bits(us_slot_t);
  localparam int PRIME_W = $clog2(READ_CYCLES + 1);
  localparam int TAG_W = $bits(burst_tag_t);
  localparam int TAG_DEPTH = 8;  // bursts in flight at the least codeword spacing
  localparam int KIND_W = $bits(blk_kind_e);
  localparam logic [KIND_W-1:0] KIND_SKIP = KIND_W'(3);  // stored only: first block left undecoded

  // A delay RAM entry keeps the slot layout. The first block of a codeword
  // that is not decoded is stored with KIND_SKIP, which no input block has,
  // and cw_start on it then marks a burst that has no tag entry.
  typedef struct packed {
    logic              valid;
    logic [BLK_W-1:0]  blk;
    logic [KIND_W-1:0] kind;
    logic              cw_start;
    logic              burst_start;
    logic              burst_end;    // moved to the burst's last data block
  } stored_t;

  // INPUT REGISTER
  us_slot_t [SLOTS-1:0] in_r;
  burst_tag_t tag_in_r;

  always_ff @(posedge i_clk) begin
    in_r <= i_slot;
    tag_in_r <= i_tag;
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) in_r[s].valid <= 1'b0;
    end
  end

  // BURST TAGS IN
  // A burst that finds the tag FIFO full is not decoded.
  logic tag_offer;
  logic tag_ready;
  logic tagless_r;
  logic [SLOTS-1:0] in_burst_start;
  logic [SLOTS-1:0] in_no_tag;
  logic [SLOTS-1:0] in_refuse;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      in_burst_start[s] = in_r[s].valid && in_r[s].burst_start;
      in_no_tag[s] = in_burst_start[s] && !tag_ready;
    end
    in_refuse[0] = in_burst_start[0] ? !tag_ready : tagless_r;
    in_refuse[1] = |in_burst_start ? !tag_ready : tagless_r;
  end

  assign tag_offer = |in_burst_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tagless_r <= 1'b0;
    else if (tag_offer) tagless_r <= !tag_ready;
  end

  // CODEWORD TRACKING
  logic [SLOTS-1:0] in_valid;
  blk_kind_e [SLOTS-1:0] in_kind;
  logic [SLOTS-1:0] in_cw_start;
  logic [SLOTS-1:0] in_burst_end;
  logic [SLOTS-1:0][FEC_BLK_W-1:0] in_code;
  logic [SLOTS-1:0] in_member;
  logic [SLOTS-1:0] in_start;
  logic [SLOTS-1:0] in_skip;
  logic [SLOTS-1:0] in_lane;
  logic [SLOTS-1:0][INDEX_W-1:0] in_index;
  logic [SLOTS-1:0][SEQ_W-1:0] in_seq;
  logic [LANES-1:0] in_done;
  logic [LANES-1:0] in_bad;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      in_valid[s] = in_r[s].valid;
      in_kind[s] = in_r[s].kind;
      in_cw_start[s] = in_r[s].cw_start;
      in_burst_end[s] = in_r[s].burst_end;
      in_code[s] = (in_r[s].kind == BK_PARITY) ? {1'b0, in_r[s].blk[BLK_W-1:2]} :
          {in_r[s].blk[BLK_W-1:2], in_r[s].blk[0]};
    end
  end

  bat_us_fec_track #(
      .INDEX_W     (INDEX_W),
      .SEQ_W       (SEQ_W),
      .ADMIT       (1'b1),
      .REUSE_CYCLES(REUSE_CYCLES)
  ) u_in_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (in_valid),
      .i_kind     (in_kind),
      .i_cw_start (in_cw_start),
      .i_burst_end(in_burst_end),
      .i_refuse   (in_refuse),
      .o_member   (in_member),
      .o_start    (in_start),
      .o_skip     (in_skip),
      .o_lane     (in_lane),
      .o_index    (in_index),
      .o_seq      (in_seq),
      .o_done     (in_done),
      .o_bad      (in_bad)
  );

  // LANES
  logic [SLOTS-1:0] out_member;
  logic [SLOTS-1:0] out_lane;
  logic [SLOTS-1:0][INDEX_W-1:0] out_index;
  logic [SLOTS-1:0][SEQ_W-1:0] out_seq;
  logic [LANES-1:0][SLOTS-1:0][FEC_BLK_W-1:0] lane_mask;
  logic [LANES-1:0] lane_held;
  logic [LANES-1:0] lane_pass;
  logic [LANES-1:0][4:0] lane_symbols;
  logic [LANES-1:0][SEQ_W-1:0] lane_seq;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [SLOTS-1:0] member;
    logic [SLOTS-1:0] start;
    logic [SEQ_W-1:0] seq;

    always_comb begin
      for (int s = 0; s < SLOTS; s++) begin
        member[s] = in_member[s] && in_lane[s] == 1'(lane);
        start[s]  = in_start[s] && in_lane[s] == 1'(lane);
      end
      seq = start[1] ? in_seq[1] : in_seq[0];
    end

    bat_us_fec_lane #(
        .INDEX_W      (INDEX_W),
        .SEQ_W        (SEQ_W),
        .DECIDE_CYCLES(DECIDE_CYCLES),
        .REUSE_CYCLES (REUSE_CYCLES)
    ) u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_member  (member),
        .i_code    (in_code),
        .i_kind    (in_kind),
        .i_index   (in_index),
        .i_start   (start),
        .i_seq     (seq),
        .i_done    (in_done[lane]),
        .i_bad     (in_bad[lane]),
        .i_rd_index(out_index),
        .o_rd_mask (lane_mask[lane]),
        .o_dec_held(lane_held[lane]),
        .o_pass    (lane_pass[lane]),
        .o_symbols (lane_symbols[lane]),
        .o_seq     (lane_seq[lane])
    );
  end

  // STORE PIPELINE
  // Blocks wait STORE_CYCLES before the delay RAM. By then the rest of a
  // codeword's parity has arrived, so a burst that ends on a parity block has
  // burst_end moved to its last data block before it is stored.
  stored_t [SLOTS-1:0] mark_word;
  stored_t [SLOTS-1:0] store1_r;
  stored_t [SLOTS-1:0] store2_r;
  stored_t [SLOTS-1:0] store_word;
  stored_t [3*SLOTS-1:0] ahead;
  logic [SLOTS-1:0] skip_mark;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      skip_mark[s] = (in_skip[s] || in_no_tag[s]) && in_r[s].kind != BK_PARITY;
      mark_word[s].valid = in_r[s].valid;
      mark_word[s].blk = in_r[s].blk;
      mark_word[s].kind = skip_mark[s] ? KIND_SKIP : in_r[s].kind;
      mark_word[s].cw_start = skip_mark[s] ? in_no_tag[s] : in_r[s].cw_start && !in_skip[s];
      mark_word[s].burst_start = in_r[s].burst_start;
      mark_word[s].burst_end = in_r[s].burst_end;
    end
  end

  always_ff @(posedge i_clk) begin
    store1_r <= mark_word;
    store2_r <= store1_r;
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        store1_r[s].valid <= 1'b0;
        store2_r[s].valid <= 1'b0;
      end
    end
  end

  // Blocks in line order, the one about to be stored first
  assign ahead = {mark_word, store1_r, store2_r};

  always_comb begin
    logic parity_run;
    store_word = store2_r;
    for (int s = 0; s < SLOTS; s++) begin
      parity_run = store2_r[s].valid && store2_r[s].kind != KIND_W'(BK_PARITY);
      for (int d = 1; d <= CW_PAR; d++) begin
        parity_run = parity_run && ahead[s+d].valid && ahead[s+d].kind == KIND_W'(BK_PARITY);
        if (parity_run && ahead[s+d].burst_end) store_word[s].burst_end = 1'b1;
      end
    end
  end

  // DELAY RAM
  // Written every cycle out of reset, so every block is read back READ_CYCLES
  // after it entered the input register.
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr;
  logic [WORD_W-1:0] rd_word;
  stored_t [SLOTS-1:0] rd_slot;
  logic [PRIME_W-1:0] prime_r;
  logic primed;

  assign rd_addr = wr_addr_r - ADDR_W'(READ_CYCLES - 1 - STORE_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_addr_r <= '0;
    else wr_addr_r <= wr_addr_r + 1'b1;
  end

  bat_ram_2p #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(WORD_W)
  ) u_delay (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(store_word),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_word)
  );

  assign rd_slot = rd_word;

  // Entries written before the reset ended are never read out as blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prime_r <= '0;
    else if (!primed) prime_r <= prime_r + 1'b1;
  end

  assign primed = prime_r == PRIME_W'(READ_CYCLES);

  // OUTPUT TRACKING
  // The output tracker sees only the codewords that the input tracker gave a
  // lane, in the same order, so it hands them the same lanes and indices.
  logic [SLOTS-1:0] out_valid;
  logic [SLOTS-1:0] out_skipped;
  blk_kind_e [SLOTS-1:0] out_kind;
  logic [SLOTS-1:0] out_cw_start;
  logic [SLOTS-1:0] out_burst_end;
  logic [SLOTS-1:0] out_start;
  logic [SLOTS-1:0] out_skip;
  // The output tracker's framing pulses repeat the input tracker's
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] out_done;
  logic [LANES-1:0] out_bad;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      out_valid[s] = primed && rd_slot[s].valid;
      out_skipped[s] = rd_slot[s].kind == KIND_SKIP;
      out_kind[s] = out_skipped[s] ? BK_DATA : blk_kind_e'(rd_slot[s].kind);
      out_cw_start[s] = rd_slot[s].cw_start || out_skipped[s];
      out_burst_end[s] = rd_slot[s].burst_end;
    end
  end

  bat_us_fec_track #(
      .INDEX_W     (INDEX_W),
      .SEQ_W       (SEQ_W),
      .ADMIT       (1'b0),
      .REUSE_CYCLES(REUSE_CYCLES)
  ) u_out_track (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (out_valid),
      .i_kind     (out_kind),
      .i_cw_start (out_cw_start),
      .i_burst_end(out_burst_end),
      .i_refuse   (out_skipped),
      .o_member   (out_member),
      .o_start    (out_start),
      .o_skip     (out_skip),
      .o_lane     (out_lane),
      .o_index    (out_index),
      .o_seq      (out_seq),
      .o_done     (out_done),
      .o_bad      (out_bad)
  );

  // CORRECTION
  // A passing codeword gets its corrections and every data block's second
  // header bit rebuilt from the first. Any other block leaves as received.
  fec_slot_t [SLOTS-1:0] slot_nxt;
  logic [SLOTS-1:0] pass;
  logic [SLOTS-1:0][FEC_BLK_W-1:0] reduced;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pass[s] = out_member[s] && lane_pass[out_lane[s]];
      reduced[s] = {rd_slot[s].blk[BLK_W-1:2], rd_slot[s].blk[0]};
      if (pass[s]) reduced[s] = reduced[s] ^ lane_mask[out_lane[s]][s];

      slot_nxt[s].valid = out_valid[s] && rd_slot[s].kind != KIND_W'(BK_PARITY);
      slot_nxt[s].blk = pass[s] ? {reduced[s][FEC_BLK_W-1:1], !reduced[s][0], reduced[s][0]} :
          rd_slot[s].blk;
      slot_nxt[s].bad = !pass[s];
      slot_nxt[s].burst_start = rd_slot[s].burst_start;
      slot_nxt[s].burst_end = rd_slot[s].burst_end;
    end
  end

  always_ff @(posedge i_clk) begin
    o_slot <= slot_nxt;
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) o_slot[s].valid <= 1'b0;
    end
  end

  // BURST TAGS OUT
  // A burst without a tag entry leaves with the last tag that was sent.
  logic tag_pop;
  logic tag_avail;
  logic [TAG_W-1:0] tag_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOTS-1:0] out_tagged;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      out_tagged[s] = out_valid[s] && rd_slot[s].burst_start && !(out_skipped[s] && rd_slot[s].cw_start);
    end
  end

  assign tag_pop = |out_tagged;

  bat_fifo #(
      .WIDTH         (TAG_W),
      .DEPTH         (TAG_DEPTH),
      .OVERFLOW_CHECK(1'b0)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tag_offer),
      .i_data (tag_in_r),
      .o_ready(tag_ready),
      .o_valid(tag_avail),
      .o_data (tag_head),
      .i_ready(tag_pop),
      .o_level(tag_level)
  );

  always_ff @(posedge i_clk) begin
    if (tag_pop) o_tag <= tag_head;
  end

  // EVENTS
  // A codeword is counted as its first block leaves, so events come in
  // codeword order and at most one per cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt <= '0;
      o_sym_corr <= '0;
    end else begin
      o_evt <= '0;
      o_sym_corr <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (out_skip[s]) begin
          o_evt[EV_FEC_CW_FAIL] <= 1'b1;
        end else if (out_start[s]) begin
          if (!lane_pass[out_lane[s]]) begin
            o_evt[EV_FEC_CW_FAIL] <= 1'b1;
          end else if (lane_symbols[out_lane[s]] == '0) begin
            o_evt[EV_FEC_CW_OK] <= 1'b1;
          end else begin
            o_evt[EV_FEC_CW_CORR] <= 1'b1;
            o_sym_corr <= lane_symbols[out_lane[s]];
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every data block leaves exactly LATENCY cycles after it arrived
  logic [LATENCY-1:0][SLOTS-1:0] arrived_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        arrived_r[0][s] <= i_slot[s].valid && i_slot[s].kind != BK_PARITY;
      end
      for (int d = 1; d < LATENCY; d++) arrived_r[d] <= arrived_r[d-1];
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_latency
    a_fixed_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot[s].valid == arrived_r[LATENCY-1][s])
    else $error("bat_us_fec: block left off the fixed latency");
  end

  a_one_burst_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&in_burst_start))
  else $error("bat_us_fec: two burst starts in one cycle");

  a_one_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones({out_start, out_skip}) <= 1)
  else $error("bat_us_fec: two codewords counted in one cycle");

  a_tag_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop |-> tag_avail)
  else $error("bat_us_fec: burst start leaves without its tag");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_verdict_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_start[s] || (out_member[s] && slot_nxt[s].valid)
        |-> lane_held[out_lane[s]] && lane_seq[out_lane[s]] == out_seq[s])
    else $error("bat_us_fec: block leaves before its codeword's verdict");

    logic known;

    assign known = !$isunknown(rd_slot[s]);

    a_block_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid[s] |-> known)
    else $error("bat_us_fec: unknown block read from the delay RAM");
  end
`endif

endmodule
