// Placed upstream windows against each other and against the list and GATE credits.
module bat_fv_grant_chk
  import bat_pkg::*;
#(
    parameter tq_t DRAIN = 32'd200,  // GATE queue drain bound of the unit
    parameter tq_t DISC_SPAN = 32'd12512,  // added to a discovery window
    localparam int CNT_W = $clog2(WIN_LIST_DEPTH + 1),
    localparam int GCREDIT_W = $clog2(GATE_FIFO_DEPTH + 1),
    localparam int GCNT_W = $clog2(GATE_GRANTS_MAX + 1)
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input cfg_t  i_cfg,
    input time_t i_now,

    // Requests as taken, and the LLID rates
    input logic                    accept,
    input grant_req_t              req,
    input logic       [LLID_N-1:0] i_llid_rate_1g,

    // Grant state
    input logic                 s1_valid_r,
    input logic                 s1_flush_r,
    input logic                 s1_close_r,
    input logic                 s2_valid_r,
    input logic                 s2_flush_r,
    input logic                 s2_close_r,
    input logic                 s2_place,
    input tq_t                  s2_earliest_r,
    input tq_t                  s2_span_stop_r,
    input tq_t                  s2_span_free_r,
    input tq_t                  next_free_r,
    input logic                 unit_prev_valid_r,  // the unit's own overlap reference
    input tq_t                  unit_prev_end_r,
    input logic                 s3_append,
    input win_t                 s3_entry,
    input logic                 gate_push,
    input logic [    CNT_W-1:0] list_credit_r,
    input logic [    CNT_W-1:0] list_count,
    input logic [GCREDIT_W-1:0] gate_credit_r,
    input logic [GCREDIT_W-1:0] gate_level,
    input logic                 group_open_r,
    input logic [   GCNT_W-1:0] group_count_r
);

  // GAP
  // The gap after a 10G window, max(LASER_OFF + GUARD, 2 WIN_TOL, WIN_TOL + 4
  // - LASER_ON - SYNC_TIME, RX_RESET_LEAD + WIN_TOL + 7), and after a 1G
  // window, max(LASER_OFF_1G + GUARD, 2 WIN_TOL, RX_RESET_LEAD + WIN_TOL + 7),
  // from the configuration of the cycle before its request was taken. That is
  // three cycles before stage 2 and four before the append.
  cfg_t cfg_q1;
  cfg_t cfg_q2;
  cfg_t cfg_q3;
  cfg_t cfg_q4;
  tq_t  gap_s2;
  tq_t  gap;
  tq_t  first_arrival;

  function automatic tq_t rule_gap(input cfg_t cfg);
    tq_t gap;
    tq_t overhead;
    tq_t need;
    tq_t tol_pair;
    tq_t reset_clear;
    gap         = tq_t'(cfg.laser_off) + tq_t'(cfg.guard);
    overhead    = tq_t'(cfg.laser_on) + tq_t'(cfg.sync_time);
    need        = tq_t'(cfg.win_tol) + 32'd4;
    tol_pair    = 2 * tq_t'(cfg.win_tol);
    reset_clear = tq_t'(cfg.rx_reset_lead) + tq_t'(cfg.win_tol) + 32'd7;
    if (need > overhead && need - overhead > gap) gap = need - overhead;
    if (tol_pair > gap) gap = tol_pair;
    if (reset_clear > gap) gap = reset_clear;
    return gap;
  endfunction

  function automatic tq_t rule_gap_1g(input cfg_t cfg);
    tq_t gap;
    tq_t tol_pair;
    tq_t reset_clear;
    gap         = tq_t'(cfg.laser_off_1g) + tq_t'(cfg.guard);
    tol_pair    = 2 * tq_t'(cfg.win_tol);
    reset_clear = tq_t'(cfg.rx_reset_lead) + tq_t'(cfg.win_tol) + 32'd7;
    if (tol_pair > gap) gap = tol_pair;
    if (reset_clear > gap) gap = reset_clear;
    return gap;
  endfunction

  // Expected delimiter of a 10G window, expected first /S/ of a 1G window
  function automatic tq_t rule_first_arrival(input cfg_t cfg, input logic rate_1g);
    if (rate_1g) return tq_t'(cfg.laser_on_1g) + tq_t'(cfg.sync_time_1g);
    return tq_t'(cfg.laser_on) + tq_t'(cfg.sync_time);
  endfunction

  // RATE
  // A discovery request brings its rate and any other request takes its
  // LLID's rate in the cycle it is taken. Stage 1 follows that cycle.
  logic rate_s1_r;
  logic rate_s2_r;
  logic rate_s3_r;

  always_ff @(posedge i_clk) begin
    if (accept) rate_s1_r <= req.disc ? req.rate_1g : i_llid_rate_1g[req.llid];
    rate_s2_r <= rate_s1_r;
    rate_s3_r <= rate_s2_r;
  end

  always_ff @(posedge i_clk) begin
    cfg_q1 <= i_cfg;
    cfg_q2 <= cfg_q1;
    cfg_q3 <= cfg_q2;
    cfg_q4 <= cfg_q3;
  end

  assign gap_s2 = rate_s2_r ? rule_gap_1g(cfg_q3) : rule_gap(cfg_q3);
  assign gap = rate_s3_r ? rule_gap_1g(cfg_q4) : rule_gap(cfg_q4);
  assign first_arrival = rule_first_arrival(cfg_q4, rate_s3_r);

  // LAST WINDOW
  // The latest appended window, forgotten once now has passed its end plus
  // gap, because nothing can then be placed against it. Its end, rate and
  // the configuration it was placed with are kept for the arrival check.
  tq_t  prev_free_r;
  tq_t  prev_stop_r;
  logic prev_rate_1g_r;
  cfg_t prev_cfg_r;
  logic prev_valid_r;
  tq_t  prev_gap;
  tq_t  prev_off_guard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      prev_free_r  <= '0;
    end else if (s3_append) begin
      prev_valid_r <= 1'b1;
      prev_free_r  <= s3_entry.stop + gap;
    end else if (tq_before(prev_free_r, i_now.tq)) begin
      prev_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_append) begin
      prev_stop_r    <= s3_entry.stop;
      prev_rate_1g_r <= rate_s3_r;
      prev_cfg_r     <= cfg_q4;
    end
  end

  assign prev_gap = prev_rate_1g_r ? rule_gap_1g(prev_cfg_r) : rule_gap(prev_cfg_r);
  assign prev_off_guard = prev_rate_1g_r
      ? tq_t'(prev_cfg_r.laser_off_1g) + tq_t'(prev_cfg_r.guard)
      : tq_t'(prev_cfg_r.laser_off) + tq_t'(prev_cfg_r.guard);

  // PLACEMENT STATE
  // What the placement rule keeps between requests: next_free is the end plus
  // gap of the latest placed window, or now once that has passed, and it stays
  // within the horizon that the requesters keep to. Every signed time
  // comparison is then taken well inside 2^31. The unit samples now a cycle
  // before it uses it, so these are stated against last cycle's now, which
  // also keeps them true on a bench that moves time forward in large steps.
  localparam tq_t SPAN_MAX = tq_t'(2 ** 16 - 1) + DISC_SPAN;
  localparam tq_t EARLIEST_MAX = tq_t'(2 * (2 ** 16 - 1)) + DRAIN;
  localparam tq_t AHEAD_MAX = 32'h1000_0000;

  tq_t  now_q;
  logic run_q;
  logic free_ahead;
  logic free_after_prev;
  logic free_after_append;
  logic earliest_range;
  logic span_range;
  logic prev_end;
  logic unit_reference;

  always_ff @(posedge i_clk) begin
    now_q <= i_now.tq;
    run_q <= i_rst_n;
  end

  always_comb begin
    free_ahead = !run_q ||
        (!tq_before(next_free_r, now_q) && tq_diff(next_free_r, now_q) <= $signed(AHEAD_MAX));
    free_after_prev = !prev_valid_r || !tq_before(next_free_r, prev_free_r);
    free_after_append = !s3_append || next_free_r == s3_entry.stop + gap;
    earliest_range = !s2_place || !run_q ||
        (tq_diff(s2_earliest_r, now_q) >= $signed(DRAIN) &&
         tq_diff(s2_earliest_r, now_q) <= $signed(EARLIEST_MAX));
    span_range = !s2_place || (s2_span_stop_r <= SPAN_MAX
        && s2_span_free_r == s2_span_stop_r + gap_s2);
    unit_reference = !unit_prev_valid_r || unit_prev_end_r == next_free_r;
    prev_end = !prev_valid_r || prev_free_r == prev_stop_r + prev_gap;
  end

  // PROPERTIES
  logic [CNT_W:0] list_inflight;
  logic [GCREDIT_W:0] gate_inflight;
  logic after_prev;
  logic arrivals_apart;
  logic entry_rate;
  logic entry_first_arrival;
  logic not_in_past;
  logic list_credit;
  logic gate_credit;
  logic group_room;

  always_comb begin
    list_inflight = (CNT_W + 1)'(s1_valid_r && !s1_flush_r) + (CNT_W + 1)'(s2_place)
        + (CNT_W + 1)'(s3_append);
    gate_inflight = (GCREDIT_W + 1)'(s1_valid_r && s1_close_r)
        + (GCREDIT_W + 1)'(s2_valid_r && s2_close_r) + (GCREDIT_W + 1)'(gate_push);
    after_prev = !s3_append || !prev_valid_r || !tq_before(s3_entry.start, prev_free_r);
    // The previous burst's last arrival (its end plus WIN_TOL) and laser-off
    // time are over before the next one's earliest arrival (its start less
    // WIN_TOL), whatever the two rates.
    arrivals_apart = !s3_append || !prev_valid_r ||
        (!tq_before(s3_entry.start, prev_stop_r + 2 * tq_t'(prev_cfg_r.win_tol)) &&
         !tq_before(s3_entry.start, prev_stop_r + prev_off_guard));
    entry_rate = !s3_append || s3_entry.rate_1g == rate_s3_r;
    entry_first_arrival = !s3_append || s3_entry.bd == s3_entry.start + first_arrival;
    not_in_past = !s3_append || !run_q || !tq_before(s3_entry.start, now_q);
    list_credit = (CNT_W + 1)'(list_credit_r) + list_inflight + (CNT_W + 1)'(list_count)
        == (CNT_W + 1)'(WIN_LIST_DEPTH);
    gate_credit = (GCREDIT_W + 1)'(gate_credit_r) + gate_inflight + (GCREDIT_W + 1)'(gate_level)
        == (GCREDIT_W + 1)'(GATE_FIFO_DEPTH);
    // An open group has one to three grants and holds list room for the rest
    // and a GATE FIFO slot
    if (!group_open_r) group_room = group_count_r == '0;
    else
      group_room = group_count_r != '0 && group_count_r < GCNT_W'(GATE_GRANTS_MAX)
          && gate_credit_r != '0 && (CNT_W + 1)'(list_credit_r) + (CNT_W + 1)'(group_count_r)
          >= (CNT_W + 1)'(GATE_GRANTS_MAX);
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_no_overlap : assert (after_prev);
      a_arrivals_apart : assert (arrivals_apart);
      a_entry_rate : assert (entry_rate);
      a_entry_first_arrival : assert (entry_first_arrival);
      a_not_in_past : assert (not_in_past);
      a_list_credit : assert (list_credit);
      a_gate_credit : assert (gate_credit);
      a_group_room : assert (group_room);
      a_free_ahead : assert (free_ahead);
      a_free_after_prev : assert (free_after_prev);
      a_free_after_append : assert (free_after_append);
      a_earliest_range : assert (earliest_range);
      a_span_range : assert (span_range);
      a_unit_reference : assert (unit_reference);
      a_prev_end : assert (prev_end);

      c_back_to_back : cover (s3_append && prev_valid_r && s3_entry.start == prev_free_r);
      c_discovery : cover (s3_append && s3_entry.disc && prev_valid_r);
      c_credit_low : cover (list_credit_r < CNT_W'(WIN_LIST_DEPTH - 2) && gate_credit_r == '0);
      c_1g_after_10g :
      cover (s3_append && prev_valid_r && !prev_rate_1g_r && s3_entry.rate_1g
          && s3_entry.start == prev_free_r);
      c_10g_after_1g :
      cover (s3_append && prev_valid_r && prev_rate_1g_r && !s3_entry.rate_1g
          && s3_entry.start == prev_free_r);
      c_1g_discovery : cover (s3_append && s3_entry.disc && s3_entry.rate_1g && prev_valid_r);
    end
  end
`else
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) after_prev)
  else
    $error(
        "grant check: window at %0d before the previous end plus gap %0d",
        s3_entry.start,
        prev_free_r
    );

  a_arrivals_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrivals_apart)
  else
    $error(
        "grant check: window at %0d inside the arrival zone or laser-off time of the one ending at %0d",
        s3_entry.start,
        prev_stop_r
    );

  a_entry_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_rate)
  else $error("grant check: window listed with rate %0d, not %0d", s3_entry.rate_1g, rate_s3_r);

  a_entry_first_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_first_arrival)
  else
    $error(
        "grant check: expected first arrival %0d of the window at %0d is off",
        s3_entry.bd,
        s3_entry.start
    );

  a_not_in_past :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) not_in_past)
  else $error("grant check: window at %0d placed in the past", s3_entry.start);

  a_list_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_credit)
  else $error("grant check: list credit lost or duplicated");

  a_gate_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gate_credit)
  else $error("grant check: GATE FIFO credit lost or duplicated");

  a_group_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_room)
  else $error("grant check: open GATE group without room for the rest of its grants");

  a_free_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_ahead)
  else $error("grant check: next_free %0d out of range of now %0d", next_free_r, now_q);

  a_free_after_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_after_prev)
  else $error("grant check: next_free %0d behind the last window", next_free_r);

  a_free_after_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_after_append)
  else $error("grant check: next_free %0d is not the appended window's end plus gap", next_free_r);

  a_earliest_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) earliest_range)
  else $error("grant check: earliest arrival %0d out of range of now", s2_earliest_r);

  a_span_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) span_range)
  else $error("grant check: window span out of range");

  a_prev_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prev_end)
  else $error("grant check: kept end %0d and gap disagree with %0d", prev_stop_r, prev_free_r);

  a_unit_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_reference)
  else $error("grant check: the unit's overlap reference %0d is not next_free", unit_prev_end_r);
`endif

endmodule
