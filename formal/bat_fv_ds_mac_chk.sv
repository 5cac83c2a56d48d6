// Sideband rule at the downstream MAC output, with the scheduler state that keeps it.
module bat_fv_ds_mac_chk
  import bat_pkg::*;
  import bat_ds_mac_pkg::*;
#(
    parameter  int FIFO_DEPTH = 8,
    localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_sweep_busy,
    input xgmii_blk_t [SLOTS-1:0] o_xgmii,
    input ds_side_t   [SLOTS-1:0] o_side,

    // Scheduler state, mirrors as {phase, deficit}
    input logic [       10:0] mirror_r,
    input logic [       10:0] after_slot0,
    input logic [       10:0] after_slot1,
    input logic [        1:0] busy,
    input logic               start,
    input logic [        1:0] start_quad,
    input logic [        4:0] start_phase,
    input logic               mpcp_start,
    input logic [        5:0] bound,
    input cyc_t               cyc,
    input cyc_t               cyc_r,
    input cyc_t               tx_cyc2_r,
    input cyc_t               tx_cyc3_r,
    input logic               body_r,
    input logic [INDEX_W-1:0] index_r,
    input logic [        8:0] span_r,
    input logic [        8:0] split_r,       // {codewords, position}
    input logic [        1:0] rot_r,
    input logic               mpcp_r,
    input logic               pad_r,
    input logic               due,
    input logic               ends,
    input logic [        8:0] span,
    input logic [ QUAD_W-1:0] earliest_r,
    input logic [        2:0] busy_r,
    input logic               hold_check_r,
    input logic               tail_r,
    input logic [BYTES_W-1:0] tail_bytes_r,

    // Client beats: ingress staging, FIFO and the scheduler's head
    input logic                   head_valid,
    input logic  [           1:0] in_state_r,
    input logic  [   INDEX_W-1:0] in_count_r,
    input logic                   in_tready_r,
    input logic                   push_valid_r,
    input beat_t                  push_r,
    input logic                   fifo_push,
    input beat_t [FIFO_DEPTH-1:0] fifo_entry,
    input logic  [FIFO_PTR_W-1:0] fifo_wr_ptr_r,
    input logic  [FIFO_PTR_W-1:0] fifo_rd_ptr_r,
    input logic  [  FIFO_PTR_W:0] fifo_level_r
);

  localparam int LAG = TX_LAT;  // scheduler decision to output block
  localparam logic [8:0] SPAN_CLIENT_MAX = 9'd253;
  localparam logic [8:0] SPAN_MPCP = 9'd10;
  localparam logic [BYTES_W-1:0] TAIL_AFTER = BYTES_W'(BEAT_BYTES - 5);  // FCS and /T/ spill over

  // OUTPUT RULE
  logic live;
  logic [SLOTS-1:0] idle;
  logic [SLOTS-1:0] keep;
  logic [SLOTS-1:0][4:0] pos;
  logic [SLOTS-1:0][6:0] deficit;
  logic [SLOTS-1:0][6:0] deficit_after;
  logic framed_r;
  logic [5:0] rule_bound_r;

  bat_fv_ds_side_rule #(
      .ASSUME(1'b0)
  ) u_rule (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep_busy   (i_sweep_busy),
      .i_xgmii        (o_xgmii),
      .i_side         (o_side),
      .o_live         (live),
      .o_idle         (idle),
      .o_keep         (keep),
      .o_pos          (pos),
      .o_deficit      (deficit),
      .o_deficit_after(deficit_after),
      .o_framed_r     (framed_r),
      .o_bound_r      (rule_bound_r)
  );

  // FRAME EPOCH
  // From each start, u counts the kept blocks from the start's data position,
  // and the frame's span is known at its end. The bound of the start must
  // cover every deficit until the next start.
  logic [4:0] phase;
  logic [5:0] mirror_deficit;
  logic [SLOTS-1:0] kept;
  logic framed_s_r;
  logic [4:0] p0_r;
  logic [5:0] bound_s_r;
  logic mpcp_s_r;
  logic [8:0] u_r;
  logic [8:0] end_span_r;

  assign phase = mirror_r[10:6];
  assign mirror_deficit = mirror_r[5:0];
  assign kept[0] = busy[0] || mirror_deficit == '0;
  assign kept[1] = busy[1] || after_slot0[5:0] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      framed_s_r <= 1'b0;
      p0_r       <= '0;
      bound_s_r  <= '0;
      mpcp_s_r   <= 1'b0;
      u_r        <= '0;
      end_span_r <= '0;
    end else begin
      if (start) begin
        framed_s_r <= 1'b1;
        p0_r       <= start_phase;
        bound_s_r  <= bound;
        mpcp_s_r   <= mpcp_start;
        u_r        <= 9'(start_phase) + (start_quad[1] ? 9'd1 : 9'd2);
      end else if (u_r < 9'd400) begin
        u_r <= u_r + 9'(kept[0]) + 9'(kept[1]);
      end
      if (ends) end_span_r <= span;
    end
  end

  // TRANSMIT ALIGNMENT
  // The output four cycles on carries the scheduler's busy slots as non-idle
  // blocks, its /S/ sideband in the slot of the start, and its mirror.
  ds_side_t [SLOTS-1:0] side_now;
  logic [LAG:1] live_q;
  logic [LAG:1][SLOTS-1:0] busy_q;
  logic [LAG:1][10:0] mirror_q;
  ds_side_t [LAG:1][SLOTS-1:0] side_q;
  cyc_t [LAG-1:1] cyc_q;
  logic [LAG:1] framed_q;
  logic [LAG:1][5:0] bound_q;

  always_comb begin
    side_now = '0;
    if (cyc.sop) side_now[start_quad[1]] = cyc.side;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_q <= '0;
      busy_q <= '0;
      side_q <= '0;
      framed_q <= '0;
      bound_q <= '0;
      cyc_q <= '0;
    end else begin
      cyc_q <= {cyc_q[LAG-2:1], cyc};
      framed_q <= {framed_q[LAG-1:1], framed_s_r};
      bound_q <= {bound_q[LAG-1:1], bound_s_r};
      live_q <= {live_q[LAG-1:1], live};
      busy_q <= {busy_q[LAG-1:1], busy};
      side_q <= {side_q[LAG-1:1], side_now};
    end
    mirror_q <= {mirror_q[LAG-1:1], mirror_r};
  end

  function automatic logic [10:0] step_block(input logic [10:0] mirror, input logic frame_block);
    logic [4:0] position;
    logic [5:0] owed;
    position = mirror[10:6];
    owed = mirror[5:0];
    if (!frame_block && owed != '0) owed = owed - 1'b1;
    else if (position == 5'(CW_DATA - 1)) begin
      position = '0;
      owed = owed + 6'(CW_PAR);
    end else position = position + 1'b1;
    return {position, owed};
  endfunction

  function automatic logic [10:0] step_cycle(input logic [10:0] mirror,
                                             input logic [SLOTS-1:0] frame_blocks);
    return step_block(step_block(mirror, frame_blocks[0]), frame_blocks[1]);
  endfunction

  function automatic ds_side_t [SLOTS-1:0] side_of(input cyc_t c);
    ds_side_t [SLOTS-1:0] side;
    side = '0;
    if (c.sop) side[c.sop_quad[1]] = c.side;
    return side;
  endfunction

  function automatic logic [6:0] bound_after(input ds_side_t [SLOTS-1:0] side, input logic framed,
                                             input logic [5:0] bound);
    logic [6:0] next;
    next = {framed, bound};
    for (int s = 0; s < SLOTS; s++) begin
      if (side[s].sop) next = {1'b1, side[s].bound};
    end
    return next;
  endfunction

  function automatic logic cyc_ok(input cyc_t c);
    return c.side.sop == c.sop && (!c.sop || (c.beat ? c.rot == c.sop_quad + 2'd2 && !c.sop_quad[1]
                                                       && c.first && !c.last : c.sop_quad[1]))
        && !(c.last && (c.tail || c.err)) && (c.beat || !(c.last || c.err))
        && (!((c.beat && !c.err) || c.tail) || (c.bytes >= BYTES_W'(1) && c.bytes <= BYTES_W'(BEAT_BYTES)))
        && (!c.tail || (!c.beat && c.bytes > TAIL_AFTER))
        && (!c.beat || c.last || c.err || c.bytes == BYTES_W'(BEAT_BYTES));
  endfunction

  // One scheduler cycle against the cycle before it
  function automatic logic cyc_follows(input cyc_t c, input cyc_t earlier);
    return c.tail == (earlier.last && earlier.bytes > TAIL_AFTER)
        && c.pre_hi == (earlier.sop && earlier.sop_quad == 2'd3)
        && !(c.last && (earlier.last || earlier.err))
        && (c.beat && c.first && !c.sop) == (earlier.sop && !earlier.beat)
        && (!c.beat || c.first || (earlier.beat && !earlier.last && !earlier.err
                                   && c.rot == earlier.rot && c.mpcp == earlier.mpcp))
        && (!(earlier.sop && !earlier.beat) || c.rot == earlier.sop_quad + 2'd2)
        && (!c.tail || (c.bytes == earlier.bytes && c.rot == earlier.rot));
  endfunction

  logic out_side;
  logic out_idle;
  logic out_mirror;
  logic out_bound;
  logic tx_stages;
  logic delay_chain;
  logic out_ramp;

  always_comb begin
    out_side = o_side == side_q[LAG];
    out_idle = !live || idle == ~busy_q[LAG];
    tx_stages = cyc_r === cyc_q[1] && tx_cyc2_r === cyc_q[2] && tx_cyc3_r === cyc_q[3] &&
        cyc_ok(cyc) && cyc_ok(cyc_q[1]) && cyc_ok(cyc_q[2]) && cyc_ok(cyc_q[3]) && cyc_follows(
        cyc, cyc_q[1]) && cyc_follows(cyc_q[1], cyc_q[2]) && cyc_follows(cyc_q[2], cyc_q[3]);
    out_bound = framed_r == framed_q[LAG] && rule_bound_r == bound_q[LAG];
    out_mirror = !(live && live_q[LAG]) || ({pos[0], deficit[0][5:0]} == mirror_q[LAG] && !deficit[0][6]);

    // In the first cycles after the sweep the output still carries the idle
    // blocks that were in the pipeline, two kept blocks a cycle.
    out_ramp = !live || live_q[LAG] ||
        (pos[0] == 5'(SLOTS * $countones(live_q)) && deficit[0] == '0);
    for (int k = 1; k < LAG; k++) begin
      if (live_q[k+1] && !live_q[k]) out_ramp = 1'b0;
    end
    if (live_q[1] && i_sweep_busy) out_ramp = 1'b0;

    // Each stage of the delay lines follows from the one behind it
    delay_chain =
        mirror_r == (live_q[1] ? step_cycle(mirror_q[1], busy_q[1]) : {5'(SLOTS * LAG), 6'd0}) &&
        {framed_s_r, bound_s_r} == bound_after(side_q[1], framed_q[1], bound_q[1]);
    for (int k = 1; k < LAG; k++) begin
      if (live_q[k+1] && mirror_q[k] != step_cycle(mirror_q[k+1], busy_q[k+1])) delay_chain = 1'b0;
      if ({framed_q[k], bound_q[k]} != bound_after(side_q[k+1], framed_q[k+1], bound_q[k+1])) begin
        delay_chain = 1'b0;
      end
      if (side_q[k] != side_of(cyc_q[k])) delay_chain = 1'b0;
    end
  end

  // CLIENT BEAT STREAM
  // Each beat entering the FIFO gets its index in its frame. The ingress cuts
  // a frame at beat 124, so no beat lies past it and beat 124 always ends its
  // frame within 12 bytes or with an error block.
  localparam logic [1:0] IN_IDLE = 2'd0;
  localparam logic [1:0] IN_PASS = 2'd1;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(OVERSIZE_INDEX);
  localparam logic [BYTES_W-1:0] LAST_BYTES = BYTES_W'(OVERSIZE_BYTES);

  logic [INDEX_W-1:0] next_index_r;
  logic [FIFO_DEPTH-1:0][INDEX_W-1:0] index_of_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_index_r <= '0;
    end else if (fifo_push) begin
      next_index_r <= push_r.last ? '0 : next_index_r + 1'b1;
    end
    if (fifo_push) index_of_r[fifo_wr_ptr_r] <= next_index_r;
  end

  function automatic logic beat_ok(input beat_t beat, input logic [INDEX_W-1:0] index);
    return beat.bytes >= BYTES_W'(1) && beat.bytes <= BYTES_W'(BEAT_BYTES)
        && (beat.last || beat.bytes == BYTES_W'(BEAT_BYTES)) && (!beat.err || beat.last)
        && beat.first == (index == '0) && index <= LAST_INDEX
        && (index != LAST_INDEX || (beat.last && (beat.err || beat.bytes <= LAST_BYTES)));
  endfunction

  logic fifo_beats;
  logic staged_beat;
  logic ingress_count;
  logic fifo_room;
  logic fifo_feed;
  logic head_index;

  always_comb begin
    logic [FIFO_PTR_W-1:0] slot;
    logic [FIFO_PTR_W-1:0] after;
    logic [FIFO_PTR_W-1:0] newest;
    fifo_beats = fifo_level_r <= (FIFO_PTR_W + 1)'(FIFO_DEPTH)
        && fifo_wr_ptr_r == fifo_rd_ptr_r + FIFO_PTR_W'(fifo_level_r);
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      slot  = fifo_rd_ptr_r + FIFO_PTR_W'(i);
      after = slot + 1'b1;
      if ((FIFO_PTR_W + 1)'(i) < fifo_level_r) begin
        if (!beat_ok(fifo_entry[slot], index_of_r[slot])) fifo_beats = 1'b0;
        if ((FIFO_PTR_W + 1)'(i + 1) < fifo_level_r && index_of_r[after]
            != (fifo_entry[slot].last ? '0 : index_of_r[slot] + 1'b1)) begin
          fifo_beats = 1'b0;
        end
      end
    end
    newest = fifo_wr_ptr_r - 1'b1;
    if (fifo_level_r != '0 && next_index_r
        != (fifo_entry[newest].last ? '0 : index_of_r[newest] + 1'b1)) begin
      fifo_beats = 1'b0;
    end

    staged_beat = !push_valid_r || beat_ok(push_r, next_index_r);
    if (in_state_r == IN_PASS) begin
      ingress_count = in_count_r >= INDEX_W'(1) && in_count_r <= LAST_INDEX
          && in_count_r == next_index_r + INDEX_W'(push_valid_r) && !(push_valid_r && push_r.last);
    end else begin
      ingress_count = push_valid_r ? push_r.last : next_index_r == '0;
    end
    fifo_room = 32'(fifo_level_r) + 32'(push_valid_r) <= FIFO_DEPTH
        && (!in_tready_r || 32'(fifo_level_r) + 32'(push_valid_r) <= FIFO_DEPTH - 2);
    // A beat that does not end its frame has its successor in the FIFO or
    // staged, and the ingress stalls only on a nearly full FIFO.
    fifo_feed = !(head_valid && !fifo_entry[fifo_rd_ptr_r].last)
        || fifo_level_r >= (FIFO_PTR_W + 1)'(2) || push_valid_r;
    if (in_state_r == IN_PASS && !push_valid_r && fifo_level_r < (FIFO_PTR_W + 1)'(FIFO_DEPTH - 3)) begin
      fifo_feed = 1'b0;
    end
    if (live_q[1] && 32'(fifo_level_r) + 32'(push_valid_r) <= FIFO_DEPTH - 3 && !in_tready_r) begin
      fifo_feed = 1'b0;
    end
    if (body_r && !mpcp_r && !pad_r && !head_valid) fifo_feed = 1'b0;
    head_index = !(body_r && !mpcp_r && !pad_r && head_valid) || index_of_r[fifo_rd_ptr_r] == index_r;
  end

  // SCHEDULER LEMMAS
  function automatic logic [5:0] parity_of(input logic [8:0] x);
    return {codewords(x), 2'b00};
  endfunction

  function automatic logic [4:0] position_of(input logic [8:0] x);
    return 5'(x - 9'(codewords(x)) * 9'(CW_DATA));
  endfunction

  // Blocks of the next cycle that still hold a frame ended by this last beat
  function automatic logic [2:0] blocks_after(input cyc_t c);
    logic [2:0] blocks;
    blocks = 3'(({3'b0, c.rot, 2'b00} + 7'(c.bytes) + 7'd4) >> 3);
    return c.last && blocks > 3'd1 ? blocks - 3'd1 : '0;
  endfunction

  logic [8:0] span_max;
  logic [2:0] busy_after;
  logic [6:0] hold_blocks;
  logic rule_sched;
  logic idle_before;
  logic bound_exact;
  logic body_state;
  logic body_span;
  logic hold_state;
  logic after_hold;
  logic sweep_state;
  logic sched_ranges;

  always_comb begin
    busy_after = blocks_after(cyc_r);
    if (!(cyc_r.last || cyc_r.err)) busy_after = blocks_after(cyc_q[2]) > 3'd2 ? 3'd1 : '0;
    span_max = 9'(p0_r) + (mpcp_s_r ? SPAN_MPCP : SPAN_CLIENT_MAX);
    hold_blocks = 7'(earliest_r[QUAD_W-1:1]);

    rule_sched = !framed_s_r && !start
        || after_slot0[5:0] <= (start && !start_quad[1] ? bound : bound_s_r)
        && after_slot1[5:0] <= (start ? bound : bound_s_r);
    idle_before = framed_s_r || start || (busy == '0 && !body_r && busy_r == '0 && !hold_check_r
        && earliest_r < QUAD_W'(4)
        && (mirror_deficit == '0 || (phase == '0 && mirror_deficit <= 6'(CW_PAR))));
    bound_exact = !framed_s_r ||
        (p0_r < 5'(CW_DATA) && bound_s_r ==
         (mpcp_s_r ? (codewords(9'(p0_r) + SPAN_MPCP) == '0 ? 6'(CW_PAR) :
                      parity_of(9'(p0_r) + SPAN_MPCP)) : parity_of(9'(p0_r) + SPAN_CLIENT_MAX)));
    body_state = !body_r ||
        (framed_s_r && u_r == span_r && mirror_deficit == parity_of(span_r) &&
         phase == position_of(span_r) && mpcp_r == mpcp_s_r && !hold_check_r && busy_r == '0);
    body_span = !body_r || (span_r == 9'(p0_r) + {1'b0, index_r, 1'b0} + 9'(!rot_r[1])
        && split_r[4:0] < 5'(CW_DATA) && span_r == 9'(split_r[8:5]) * 9'(CW_DATA) + 9'(split_r[4:0])
        && (cyc_r.beat ? !cyc_r.last && !cyc_r.err && cyc_r.mpcp == mpcp_r && cyc_r.rot == rot_r
                       : cyc_r.sop && cyc_r.sop_quad[1] && rot_r == cyc_r.sop_quad + 2'd2)
        && (mpcp_r ? index_r <= INDEX_W'(3) && rot_r == 2'd2 : index_r <= INDEX_W'(OVERSIZE_INDEX))
        && (!pad_r || (!mpcp_r && index_r <= INDEX_W'(PAD_LAST_INDEX))));
    hold_state = body_r || !hold_check_r || (framed_s_r && u_r <= end_span_r
        && end_span_r <= span_max && 9'(busy_r) <= end_span_r - u_r
        && phase == position_of(u_r) && mirror_deficit <= parity_of(u_r) && 9'(hold_blocks) ==
        end_span_r - u_r + 9'(parity_of(end_span_r)) - 9'(parity_of(u_r)) + 9'(mirror_deficit));
    sched_ranges = rot_r == (cyc_r.sop ? cyc_r.sop_quad + 2'd2 : cyc_r.rot)
        && (!cyc_r.beat || cyc_r.last || cyc_r.err || body_r)
        && busy_r == busy_after && tail_r == (cyc_r.last && cyc_r.bytes > TAIL_AFTER)
        && tail_bytes_r <= BYTES_W'(BEAT_BYTES)
        && (!(cyc_r.last || cyc_r.err) || (!body_r && hold_check_r && tail_bytes_r == cyc_r.bytes));
    sweep_state = !body_r && busy_r == '0 && !hold_check_r && earliest_r < QUAD_W'(4)
        && mirror_r == {5'(SLOTS * LAG), 6'd0} && !framed_s_r && framed_q == '0 && !framed_r
        && in_state_r == IN_IDLE && fifo_level_r == '0 && !push_valid_r && !in_tready_r;
    after_hold = body_r || hold_check_r || !framed_s_r || (busy_r == '0 && earliest_r < QUAD_W'(4)
        && (mirror_deficit == '0 || (phase == '0 && mirror_deficit <= 6'(CW_PAR))));
  end

`ifdef FORMAL
  // Reachability of the cases the rule is made for
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_parity_in_frame : cover (live && framed_r && deficit[1] != '0 && !idle[1]);
      c_gap_deleted : cover (live && framed_r && !keep[0] && !keep[1]);
      c_start_slot1 : cover (live && o_side[1].sop && deficit[0] != '0);
      c_mpcp_bound : cover (live && o_side[0].sop && o_side[0].bound == 6'(CW_PAR));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_out_side : assert (out_side);
      a_out_idle : assert (out_idle);
      a_out_mirror : assert (out_mirror);
      a_out_bound : assert (out_bound);
      a_tx_stages : assert (tx_stages);
      a_delay_chain : assert (delay_chain);
      a_out_ramp : assert (out_ramp);
      a_sched_ranges : assert (sched_ranges);
      a_fifo_beats : assert (fifo_beats);
      a_staged_beat : assert (staged_beat);
      a_ingress_count : assert (ingress_count);
      a_fifo_room : assert (fifo_room);
      a_fifo_feed : assert (fifo_feed);
      if (i_sweep_busy || !live_q[1]) begin
        a_sweep_state : assert (sweep_state);
      end
      if (!i_sweep_busy) begin
        a_head_index : assert (head_index);
        a_rule_sched : assert (rule_sched);
        a_idle_before : assert (idle_before);
        a_bound_exact : assert (bound_exact);
        a_body_state : assert (body_state);
        a_body_span : assert (body_span);
        a_hold_state : assert (hold_state);
        a_after_hold : assert (after_hold);
      end
    end
  end
`else
  a_out_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_side)
  else $error("MAC check: /S/ sideband out of step with the scheduler");

  a_out_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_idle)
  else $error("MAC check: idle blocks out of step with the scheduler");

  a_out_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_mirror)
  else
    $error(
        "MAC check: output position %0d deficit %0d, scheduler had %0d and %0d",
        pos[0],
        deficit[0],
        mirror_q[LAG][10:6],
        mirror_q[LAG][5:0]
    );

  a_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_bound)
  else $error("MAC check: output bound %0d out of step with the scheduler", rule_bound_r);

  a_tx_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_stages)
  else $error("MAC check: transmit stages out of step with the scheduler");

  a_out_ramp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_ramp)
  else $error("MAC check: output position %0d after the sweep, pipeline stages %b", pos[0], live_q);

  a_delay_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay_chain)
  else $error("MAC check: check delay lines out of step with each other");

  a_sched_ranges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sched_ranges)
  else $error("MAC check: scheduler state out of step with its last cycle");

  a_fifo_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_beats)
  else $error("MAC check: client beats in the FIFO out of order or past beat 124");

  a_staged_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_beat)
  else $error("MAC check: staged client beat malformed");

  a_ingress_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ingress_count)
  else $error("MAC check: ingress beat count %0d out of step with the FIFO", in_count_r);

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_room)
  else $error("MAC check: ingress FIFO without room for its staged beat");

  a_fifo_feed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_feed)
  else $error("MAC check: frame beat after the FIFO head neither held nor coming");

  a_head_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_busy) head_index)
  else $error("MAC check: FIFO head is not beat %0d of the frame", index_r);

  a_sweep_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy || !live_q[1] |-> sweep_state)
  else $error("MAC check: scheduler not idle in the sweep");

  a_rule_sched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_busy) rule_sched)
  else $error("MAC check: scheduled deficit past the bound");

  a_idle_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_busy) idle_before)
  else $error("MAC check: scheduler busy before its first start");

  a_bound_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_busy) bound_exact)
  else $error("MAC check: bound %0d does not follow from position %0d", bound_s_r, p0_r);

  a_body_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_busy) body_state)
  else $error("MAC check: mirror out of step with the frame span %0d", span_r);

  a_body_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_busy) body_span)
  else $error("MAC check: frame span %0d and beat %0d disagree", span_r, index_r);

  a_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_busy) hold_state)
  else $error("MAC check: hold of %0d blocks does not end with the deficit", hold_blocks);

  a_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_busy) after_hold)
  else $error("MAC check: deficit %0d at position %0d after the hold", mirror_deficit, phase);
`endif

endmodule
