// Transmit scheduler: frame starts, Deference, codeword mirror and FEC hold.
module bat_ds_mac_sched
  import bat_pkg::*;
  import bat_ds_mac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep_busy,

    // Client beats at the FIFO head
    input  logic  i_head_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t i_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  o_pop,

    // MPCP candidate
    input  logic        i_cand_valid,
    input  logic        i_cand_reg,
    input  logic        i_cand_cancel,
    input  logic [15:0] i_cand_llid,
    output logic        o_take,

    output cyc_t o_cyc
);

  localparam logic [4:0] PHASE_LAST = 5'(CW_DATA - 1);
  // The PCS counts the idle blocks already in the transmit pipeline when the
  // sweep ends, so the first scheduled block takes this position.
  localparam logic [4:0] SWEEP_PHASE = 5'(SLOTS * TX_LAT);
  localparam logic [8:0] SPAN_CLIENT_MAX = 9'd253;  // blocks /S/ to next /S/, 2,000 bytes
  localparam logic [8:0] SPAN_MPCP = 9'd10;
  localparam logic [INDEX_W-1:0] LAST_MPCP = INDEX_W'(3);
  localparam logic [INDEX_W-1:0] LAST_PAD = INDEX_W'(PAD_LAST_INDEX);
  localparam logic [BYTES_W-1:0] FULL = BYTES_W'(BEAT_BYTES);
  localparam logic [BYTES_W-1:0] PAD_BYTES = BYTES_W'(PAD_LAST_BYTES);
  localparam logic [BYTES_W-1:0] TAIL_AFTER = BYTES_W'(BEAT_BYTES - 5);  // FCS and /T/ spill over

  typedef struct packed {
    logic [4:0]           phase;
    logic [DEFICIT_W-1:0] deficit;
  } mirror_t;

  // A span as codewords completed and the data position in the next one
  typedef struct packed {
    logic [3:0] cw;
    logic [4:0] pos;
  } split_t;

  // Adds fewer blocks than a codeword, so at most one boundary is crossed.
  function automatic split_t split_add(input split_t s, input logic [2:0] blocks);
    split_t n;
    logic [5:0] sum;
    sum = 6'(s.pos) + 6'(blocks);
    if (sum >= 6'(CW_DATA)) begin
      n.cw  = s.cw + 1'b1;
      n.pos = 5'(sum - 6'(CW_DATA));
    end else begin
      n.cw  = s.cw;
      n.pos = 5'(sum);
    end
    return n;
  endfunction

  // One block as the PCS treats it: an all-idle block meeting a deficit is
  // deleted, any other block is kept and takes the next data position.
  function automatic mirror_t mirror_step(input mirror_t m, input logic frame_block);
    mirror_t n;
    n = m;
    if (!frame_block && m.deficit != '0) n.deficit = m.deficit - 1'b1;
    else if (m.phase == PHASE_LAST) begin
      n.phase   = '0;
      n.deficit = m.deficit + DEFICIT_W'(CW_PAR);
    end else n.phase = m.phase + 1'b1;
    return n;
  endfunction

  // STATE
  mirror_t mirror_r;
  logic [1:0] dic_r;
  logic [QUAD_W-1:0] earliest_r;  // first start lane / 4 from lane 0 of this cycle
  logic [2:0] busy_r;  // blocks of this cycle still holding the last frame
  logic body_r;  // a frame is being read
  logic mpcp_r;
  logic pad_r;
  logic [INDEX_W-1:0] index_r;
  logic [8:0] span_r;  // /S/ position plus blocks of the frame so far, for the checks
  split_t split_r;  // the same span as the logic uses it
  logic [1:0] rot_r;
  logic [15:0] llid_r;
  logic pre_hi_r;
  logic tail_r;
  logic [BYTES_W-1:0] tail_bytes_r;
  logic hold_check_r;
  logic [4:0] hold_phase_r;
  cyc_t cyc_r;

  // START DECISION
  mirror_t mid;
  logic window;
  logic [3:0] quad_ok;
  logic mpcp_try;
  logic mpcp_start;
  logic client_start;
  logic start;
  logic [1:0] start_quad;
  logic [1:0] start_rot;
  logic [4:0] start_phase;
  logic [15:0] start_llid;
  logic [5:0] bound;

  assign mid = mirror_step(mirror_r, busy_r != '0);
  assign window = !i_sweep_busy && !body_r && earliest_r < QUAD_W'(4);

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      quad_ok[q] = QUAD_W'(q) >= earliest_r && (q < 2 ? mirror_r.deficit == '0 : mid.deficit == '0);
    end
  end

  assign mpcp_try = window && i_cand_valid && quad_ok[0];
  assign mpcp_start = mpcp_try && !i_cand_cancel;
  assign client_start = window && !i_cand_valid && i_head_valid && i_head.first && quad_ok != '0;
  assign start = mpcp_start || client_start;

  always_comb begin
    start_quad = 2'd3;
    for (int q = 2; q >= 0; q--) begin
      if (quad_ok[q]) start_quad = 2'(q);
    end
    if (mpcp_start) start_quad = 2'd0;
  end

  assign start_rot   = start_quad + 2'd2;
  assign start_phase = start_quad[1] ? mid.phase : mirror_r.phase;
  assign start_llid  = mpcp_start ? i_cand_llid : i_head.bcast ? LLID_BCAST : {8'h00, i_head.link};

  // An MPCP frame has a known span, and its bound is at least one codeword's
  // parity because idle blocks after it can complete a codeword before the
  // next /S/. A client frame gets the largest bound that any frame can need
  // from its position, because its length is not known when its /S/ leaves.
  always_comb begin
    logic [3:0] cw_client;
    logic [3:0] cw_mpcp;
    cw_client = codewords({4'b0, start_phase} + SPAN_CLIENT_MAX);
    cw_mpcp   = codewords({4'b0, start_phase} + SPAN_MPCP);
    if (!mpcp_start) bound = {cw_client, 2'b00};
    else if (cw_mpcp == '0) bound = 6'(CW_PAR);
    else bound = {cw_mpcp, 2'b00};
  end

  // BEAT READ
  logic due;
  logic cur_mpcp;
  logic cur_pad;
  logic [INDEX_W-1:0] cur_index;
  logic [1:0] cur_rot;
  logic [8:0] cur_span;
  split_t cur_split;
  logic from_fifo;
  logic starve;
  logic stray;
  logic short_frame;
  logic pad_begin;
  logic beat_last;
  logic beat_err;
  logic [BYTES_W-1:0] beat_bytes;
  logic [BYTES_W-1:0] beat_keep;
  logic ends;

  assign due = body_r || (start && !start_quad[1]);
  assign cur_mpcp = body_r ? mpcp_r : mpcp_start;
  assign cur_pad = body_r && pad_r;
  assign cur_index = body_r ? index_r : '0;
  assign cur_rot = body_r ? rot_r : start_rot;
  assign cur_span = body_r ? span_r : {4'b0, start_phase};
  assign cur_split = body_r ? split_r : '{cw: '0, pos: start_phase};
  assign from_fifo = due && !cur_mpcp && !cur_pad;
  assign starve = from_fifo && !i_head_valid;

  // A beat left over from a frame ended for starvation is dropped here.
  assign stray = !body_r && i_head_valid && !i_head.first;
  assign o_pop = (from_fifo && i_head_valid) || stray;

  assign short_frame = i_head.last
      && (cur_index < LAST_PAD || (cur_index == LAST_PAD && i_head.bytes < PAD_BYTES));
  assign pad_begin = from_fifo && !starve && !i_head.err && short_frame && cur_index < LAST_PAD;

  always_comb begin
    beat_err  = 1'b0;
    beat_keep = FULL;
    if (cur_mpcp) begin
      beat_last  = cur_index == LAST_MPCP;
      beat_bytes = beat_last ? BYTES_W'(MPCP_BYTES % BEAT_BYTES) : FULL;
    end else if (cur_pad) begin
      beat_last  = cur_index == LAST_PAD;
      beat_bytes = beat_last ? PAD_BYTES : FULL;
      beat_keep  = '0;
    end else begin
      beat_err   = starve || i_head.err;
      beat_last  = i_head.last && !pad_begin;
      beat_keep  = i_head.bytes;
      beat_bytes = short_frame ? (pad_begin ? FULL : PAD_BYTES) : i_head.bytes;
    end
  end

  assign ends = due && (beat_last || beat_err);

  // FRAME END
  // The next start lane is placed by the deficit idle count, then held back by
  // the parity blocks that the frame and its gap will drag along.
  logic [1:0] remainder;
  logic shorten;
  logic [3:0] next_quads;  // next nominal /S/ lane / 4 from this cycle
  logic [2:0] busy_last;
  logic [8:0] span;
  split_t end_split;
  logic [3:0] cw;
  logic [4:0] next_phase;
  logic [1:0] dic_nxt;
  logic [QUAD_W-1:0] earliest_end;

  assign remainder = beat_bytes[1:0];
  assign shorten   = 3'(dic_r) + 3'(remainder) <= 3'd3;

  always_comb begin
    if (beat_err) begin
      next_quads = cur_rot[1] ? 4'd7 : 4'd5;
      busy_last  = {2'b0, cur_rot[1]};
      dic_nxt    = dic_r;
    end else begin
      next_quads = 4'(cur_rot) + 4'd1 + 4'(beat_bytes[4:2])
          + ((remainder != '0 && !shorten) ? 4'd4 : 4'd3);
      busy_last = 3'(({2'b0, cur_rot, 2'b0} + 6'(beat_bytes) + 6'd4) >> 3);
      if (remainder == '0) dic_nxt = dic_r;
      else if (shorten) dic_nxt = dic_r + remainder;
      else dic_nxt = dic_r - (2'd0 - remainder);
    end
  end

  // The codeword count comes from the split span, which keeps the ladder
  // compare off the path from the start decision.
  assign span = cur_span + 9'(next_quads[3:1]);
  assign end_split = split_add(cur_split, next_quads[3:1]);
  assign cw = end_split.cw;
  assign next_phase = end_split.pos;
  assign earliest_end = QUAD_W'(next_quads) + {cw, 3'b000} - QUAD_W'(4);

  // MIRROR
  logic [1:0] busy;
  mirror_t after_slot0;
  mirror_t after_slot1;

  always_comb begin
    if (start) busy = {1'b1, !start_quad[1] || busy_r != '0};
    else if (ends) busy = {busy_last != '0, 1'b1};
    else if (body_r) busy = 2'b11;
    else busy = {busy_r > 3'd1, busy_r != '0};
  end

  assign after_slot0 = mirror_step(mirror_r, busy[0]);
  assign after_slot1 = mirror_step(after_slot0, busy[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sweep_busy) begin
      mirror_r.phase   <= SWEEP_PHASE;
      mirror_r.deficit <= '0;
    end else begin
      mirror_r <= after_slot1;
    end
  end

  // LINE STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dic_r <= '0;
      earliest_r <= '0;
      busy_r <= '0;
      body_r <= 1'b0;
      mpcp_r <= 1'b0;
      pad_r <= 1'b0;
      index_r <= '0;
      span_r <= '0;
      split_r <= '0;
      rot_r <= '0;
      llid_r <= '0;
      pre_hi_r <= 1'b0;
      tail_r <= 1'b0;
      tail_bytes_r <= '0;
      hold_check_r <= 1'b0;
      hold_phase_r <= '0;
    end else begin
      pre_hi_r <= start && start_quad == 2'd3;
      tail_r   <= ends && !beat_err && beat_bytes > TAIL_AFTER;
      if (ends) tail_bytes_r <= beat_bytes;

      if (start) begin
        mpcp_r <= mpcp_start;
        rot_r  <= start_rot;
        llid_r <= start_llid;
      end

      if (due) begin
        if (ends) body_r <= 1'b0;
        else begin
          body_r  <= 1'b1;
          index_r <= cur_index + 1'b1;
          span_r  <= cur_span + 9'd2;
          split_r <= split_add(cur_split, 3'd2);
          pad_r   <= cur_pad || pad_begin;
        end
      end else if (start) begin
        body_r  <= 1'b1;
        index_r <= '0;
        span_r  <= {4'b0, start_phase} + 9'd1;
        split_r <= split_add('{cw: '0, pos: start_phase}, 3'd1);
        pad_r   <= 1'b0;
      end

      if (ends) begin
        dic_r <= dic_nxt;
        earliest_r <= earliest_end;
        busy_r <= busy_last > 3'd1 ? busy_last - 3'd1 : '0;
        hold_check_r <= 1'b1;
        hold_phase_r <= next_phase;
      end else begin
        earliest_r <= earliest_r > QUAD_W'(4) ? earliest_r - QUAD_W'(4) : '0;
        busy_r <= busy_r > 3'd2 ? busy_r - 3'd2 : '0;
        if (earliest_r < QUAD_W'(4)) hold_check_r <= 1'b0;
      end
    end
  end

  // CYCLE TO THE TRANSMIT PIPELINE
  cyc_t cyc;

  always_comb begin
    cyc.beat = due;
    cyc.fifo = from_fifo && !starve;
    cyc.mpcp = cur_mpcp;
    cyc.index = cur_index[1:0];
    cyc.first = due && cur_index == '0;
    cyc.last = due && beat_last && !beat_err;
    cyc.err = due && beat_err;
    cyc.keep = beat_keep;
    cyc.bytes = tail_r ? tail_bytes_r : beat_bytes;
    cyc.tail = tail_r;
    cyc.rot = due ? cur_rot : rot_r;
    cyc.sop = start;
    cyc.sop_quad = start_quad;
    cyc.sop_mpcp = mpcp_start;
    cyc.sop_reg = mpcp_start && i_cand_reg;
    cyc.pre_hi = pre_hi_r;
    cyc.llid = start ? start_llid : llid_r;
    cyc.side.sop = start;
    cyc.side.phase = start_phase;
    cyc.side.bound = bound;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cyc_r <= '0;
    else cyc_r <= cyc;
  end

  assign o_take = mpcp_try;
  assign o_cyc  = cyc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  mirror_t at_earliest;
  assign at_earliest = earliest_r[1] ? mid : mirror_r;

  a_start_no_deficit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> (start_quad[1] ? mid.deficit : mirror_r.deficit) == '0)
  else $error("bat_ds_mac_sched: /S/ scheduled with a deletion deficit");

  a_hold_ends_with_deficit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_check_r && earliest_r < QUAD_W'(4)
      |-> at_earliest.deficit == '0 && at_earliest.phase == hold_phase_r)
  else $error("bat_ds_mac_sched: FEC hold and mirrored deficit did not end together");

  a_mpcp_slot0_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mpcp_start |-> start_quad == 2'd0)
  else $error("bat_ds_mac_sched: MPCP frame not at byte 0 of slot 0");

  a_no_start_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy |-> !start && !o_take)
  else $error("bat_ds_mac_sched: frame started during the sweep");

  a_no_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !starve)
  else $error("bat_ds_mac_sched: FIFO empty inside a frame");

  a_continuation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      from_fifo && i_head_valid |-> i_head.first == (cur_index == '0))
  else $error("bat_ds_mac_sched: beat out of order at the FIFO head");

  a_span_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ends |-> span < 9'(11 * CW_DATA))
  else $error("bat_ds_mac_sched: frame span past the codeword ladder");

  logic [3:0] ladder_cw;
  assign ladder_cw = codewords(span);

  a_split_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ends |-> cw == ladder_cw && 9'(cw) * 9'(CW_DATA) + 9'(next_phase) == span)
  else $error("bat_ds_mac_sched: split span disagrees with the span");

  a_tail_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r |-> !due)
  else $error("bat_ds_mac_sched: beat read in a tail cycle");

  a_deficit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mirror_r.deficit <= 6'(10 * CW_PAR))
  else $error("bat_ds_mac_sched: mirrored deficit past 40");
`endif

endmodule
