// 1G window slots for the 1G receiver, its reports and its reset hold.
module bat_us_sync_arm
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    // Only the tolerance is read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t i_now,

    input logic [LLID_N-1:0] i_llid_active,

    // 1G windows as the window check pops them, so the rate is not read
    input logic i_take,
    /* verilator lint_off UNUSEDSIGNAL */
    input win_t i_win,
    /* verilator lint_on UNUSEDSIGNAL */

    // 1G receiver. The end cycle of a burst end is not read, because the
    // report comes in the last cycle of the hold.
    output us1g_arm_t [1:0] o_arm1g,
    /* verilator lint_off UNUSEDSIGNAL */
    input us1g_pcs_evt_t i_evt1g,
    /* verilator lint_on UNUSEDSIGNAL */

    // To the window check
    output logic            o_hold,    // the pulse must not rise in the next cycle
    output logic [1:0]      o_seen,    // first starts that leave their window's pulse out
    output logic [1:0][1:0] o_seen_id,

    output logic      o_evt_ok,
    output logic      o_evt_missed,
    output logic      o_evt_unexpected,
    output logic      o_evt_dereg,
    output logic      o_evt_cut,
    output logic      o_evt_collision,
    output link_evt_t o_link_delim,
    output link_evt_t o_link_missed,
    output link_evt_t o_link_cut
);

  // A slot stays up to the 9th cycle after the first cycle past its limit,
  // and the limit ends an accepted burst's hold after the 7th
  localparam int OVER_LEAVE = 9;
  localparam int OVER_CLOSED = 5;
  localparam int OVER_HOLD_END = 7;
  localparam int OVER_W = 4;
  // UI from the first UI of a first start to the localTime of its report
  // cycle, above which the report came in the 10th cycle after that UI
  localparam int LATE_UI = 9 * UI_PER_WORD;
  localparam int DELTA_W = 11;

  typedef struct packed {
    us1g_arm_t         arm;
    logic              got_burst;  // accept or dereg, for the missed count only
    logic [OVER_W-1:0] over;       // cycles since the first cycle past the limit
  } entry_t;

  function automatic logic past(input time_t t, input tq_t limit);
    return tq_diff(t.tq, limit) > 0 || (t.tq == limit && t.fifth != '0);
  endfunction

  tq_t tol;

  assign tol = tq_t'(i_cfg.win_tol);

  // SLOTS
  // Entry 0 is the older window. Both entries are compared with a report's
  // slot id, because ids count 1G windows modulo 4 and at most two are held.
  entry_t entry_r[2];
  entry_t entry_nxt[2];
  logic [1:0] next_id_r;
  logic [1:0] is_past;
  logic [1:0] leaving;
  logic [1:0] hold_over;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      is_past[e]   = entry_r[e].arm.valid && past(i_now, entry_r[e].arm.close);
      leaving[e]   = is_past[e] && entry_r[e].over == OVER_W'(OVER_LEAVE);
      hold_over[e] = is_past[e] && entry_r[e].over >= OVER_W'(OVER_HOLD_END);
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      o_arm1g[e] = entry_r[e].arm;
      o_arm1g[e].closed = is_past[e] && entry_r[e].over >= OVER_W'(OVER_CLOSED);
      o_arm1g[e].active = entry_r[e].arm.valid && i_llid_active[entry_r[e].arm.llid];
    end
  end

  // Report lookup
  logic [1:0] slot_hit;
  logic [1:0] accept_hit;
  logic [1:0] burst_hit;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      slot_hit[e]   = entry_r[e].arm.valid && entry_r[e].arm.id == i_evt1g.id;
      accept_hit[e] = i_evt1g.accept && slot_hit[e];
      burst_hit[e]  = (i_evt1g.accept || i_evt1g.dereg) && slot_hit[e];
    end
  end

  always_comb begin
    entry_t incoming;
    incoming.arm.valid = 1'b1;
    incoming.arm.id = next_id_r;
    incoming.arm.llid = i_win.llid;
    incoming.arm.disc = i_win.disc;
    incoming.arm.cancelled = i_win.cancelled;
    incoming.arm.acc_lo = i_win.disc ? i_win.start - tol : i_win.bd - tol;
    incoming.arm.acc_hi = i_win.disc ? i_win.stop + tol : i_win.bd + tol;
    incoming.arm.close = i_win.stop + tol;
    incoming.arm.closed = 1'b0;
    incoming.arm.active = 1'b0;
    incoming.got_burst = 1'b0;
    incoming.over = '0;

    for (int e = 0; e < 2; e++) begin
      entry_nxt[e] = entry_r[e];
      if (burst_hit[e]) entry_nxt[e].got_burst = 1'b1;
      if (!is_past[e]) entry_nxt[e].over = '0;
      else if (entry_r[e].over != '1) entry_nxt[e].over = entry_r[e].over + 1'b1;
    end

    if (leaving[0]) begin
      entry_nxt[0] = entry_nxt[1];
      entry_nxt[1] = '0;
    end
    if (i_take) begin
      if (!entry_nxt[0].arm.valid) entry_nxt[0] = incoming;
      else entry_nxt[1] = incoming;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r[0] <= '0;
      entry_r[1] <= '0;
      next_id_r  <= '0;
    end else begin
      entry_r[0] <= entry_nxt[0];
      entry_r[1] <= entry_nxt[1];
      if (i_take) next_id_r <= next_id_r + 1'b1;
    end
  end

  // DISCOVERY FLAG BY SLOT ID
  // A cut can be reported after its slot has left, so the flag is kept for
  // every id until the id comes round again.
  logic [3:0] disc_by_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) disc_by_id_r <= '0;
    else if (i_take) disc_by_id_r[next_id_r] <= i_win.disc;
  end

  // RECEIVER RESET HOLD
  // The hold starts in the 11th cycle after the cycle that held the first
  // UI, so a report in the 10th cycle holds the pulse at once. A burst end
  // report arrives in the last cycle of its hold and releases it in that
  // same cycle.
  logic hold_r;
  logic [1:0] hold_id_r;
  logic [DELTA_W-1:0] late_ui;
  logic report_late;
  logic hold_lim;
  logic accept_lim;

  logic [5:0] tq_gap;

  assign tq_gap = 6'(i_now.tq - i_evt1g.arrival.tq);
  assign late_ui = DELTA_W'(tq_gap) * DELTA_W'(UI_PER_TQ)
      + DELTA_W'(i_now.fifth) * DELTA_W'(UI_PER_FIFTH)
      - DELTA_W'(i_evt1g.arrival.fifth) * DELTA_W'(UI_PER_FIFTH)
      - DELTA_W'(i_evt1g.arrival.ui);

  assign report_late = late_ui > DELTA_W'(LATE_UI);

  always_comb begin
    hold_lim   = 1'b1;
    accept_lim = 1'b1;
    for (int e = 0; e < 2; e++) begin
      if (entry_r[e].arm.valid && entry_r[e].arm.id == hold_id_r) hold_lim = hold_over[e];
      if (accept_hit[e]) accept_lim = hold_over[e];
    end
  end

  assign o_hold = (hold_r && !hold_lim && !i_evt1g.burst_end)
      || (i_evt1g.accept && report_late && !accept_lim);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r    <= 1'b0;
      hold_id_r <= '0;
    end else if (i_evt1g.accept) begin
      hold_r    <= !accept_lim;
      hold_id_r <= i_evt1g.id;
    end else if (i_evt1g.burst_end || hold_lim) begin
      hold_r <= 1'b0;
    end
  end

  // LEAVE-OUT
  // The dereg report carries no arrival, so it leaves its window's pulse out
  // at once. An accept does so from the cycle its hold starts, which is the
  // next cycle when it came in the 9th cycle after its first UI.
  logic seen_late_r;
  logic [1:0] seen_late_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_late_r    <= 1'b0;
      seen_late_id_r <= '0;
    end else begin
      seen_late_r    <= i_evt1g.accept && !report_late;
      seen_late_id_r <= i_evt1g.id;
    end
  end

  assign o_seen[0]    = i_evt1g.dereg || (i_evt1g.accept && report_late);
  assign o_seen_id[0] = i_evt1g.id;
  assign o_seen[1]    = seen_late_r;
  assign o_seen_id[1] = seen_late_id_r;

  // COUNTS
  logic missed;

  assign missed = leaving[0] && !entry_r[0].arm.disc && !entry_r[0].arm.cancelled
      && !entry_r[0].got_burst && !burst_hit[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_ok         <= 1'b0;
      o_evt_missed     <= 1'b0;
      o_evt_unexpected <= 1'b0;
      o_evt_dereg      <= 1'b0;
      o_evt_cut        <= 1'b0;
      o_evt_collision  <= 1'b0;
      o_link_delim     <= '0;
      o_link_missed    <= '0;
      o_link_cut       <= '0;
    end else begin
      o_evt_ok             <= i_evt1g.accept;
      o_evt_missed         <= missed;
      o_evt_unexpected     <= i_evt1g.unexpected;
      o_evt_dereg          <= i_evt1g.dereg;
      o_evt_cut            <= i_evt1g.cut;
      o_evt_collision      <= i_evt1g.collision;

      o_link_delim.valid   <= (i_evt1g.accept && !disc_by_id_r[i_evt1g.id]) || i_evt1g.dereg;
      o_link_delim.link    <= i_evt1g.llid;
      o_link_delim.cnt     <= i_evt1g.accept ? MIB_BURST_OK : MIB_BURST_DEREG;
      o_link_delim.inc     <= 3'd1;
      o_link_delim.bytes   <= '0;
      o_link_delim.marked  <= 1'b0;

      o_link_missed.valid  <= missed;
      o_link_missed.link   <= entry_r[0].arm.llid;
      o_link_missed.cnt    <= MIB_BURST_MISSED;
      o_link_missed.inc    <= 3'd1;
      o_link_missed.bytes  <= '0;
      o_link_missed.marked <= 1'b0;

      o_link_cut.valid     <= i_evt1g.cut && !disc_by_id_r[i_evt1g.id];
      o_link_cut.link      <= i_evt1g.llid;
      o_link_cut.cnt       <= MIB_BURST_CUT;
      o_link_cut.inc       <= 3'd1;
      o_link_cut.bytes     <= '0;
      o_link_cut.marked    <= 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slots_compact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_r[1].arm.valid |-> entry_r[0].arm.valid)
  else $error("bat_us_sync_arm: newer slot filled before the older");

  a_no_third_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !entry_r[1].arm.valid || leaving[0])
  else $error("bat_us_sync_arm: 1G window popped with both slots held");

  a_leave_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !leaving[1])
  else $error("bat_us_sync_arm: newer slot past its stay before the older");

  a_ids_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_r[1].arm.valid |-> entry_r[0].arm.id != entry_r[1].arm.id)
  else $error("bat_us_sync_arm: two slots with one id");

  a_accept_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt1g.accept |-> accept_hit != '0)
  else $error("bat_us_sync_arm: accept for a slot that is not held");

  a_one_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_evt1g.accept, i_evt1g.unexpected, i_evt1g.dereg}
  ))
  else $error("bat_us_sync_arm: first start with more than one outcome");

  a_report_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt1g.accept |-> late_ui > DELTA_W'(LATE_UI - UI_PER_WORD)
      && late_ui <= DELTA_W'(LATE_UI + UI_PER_WORD))
  else $error("bat_us_sync_arm: accept not in the 9th or 10th cycle after its first UI");
`endif

endmodule
