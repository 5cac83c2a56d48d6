// Window check of burst delimiters against the expected-arrival list.
module bat_us_sync_win
  import bat_pkg::*;
#(
    parameter bit US1G_EN = 1'b1
) (
    input logic  i_clk,
    input logic  i_rst_n,
    // Only the tolerance, the receiver reset lead and the seed are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t i_now,
    input logic  i_sweep_busy,

    // Hit stage of the delimiter search
    input time_t        i_word_time,
    input logic         i_hit,
    input logic   [7:0] i_shift,
    input ltime_t       i_bd_time,

    input logic [LLID_N-1:0] i_llid_active,
    input logic              i_sd,
    input logic              i_busy,         // a burst is being aligned

    // 1G receiver, seen through the 1G slots
    input logic            i_hold1g,    // an accepted 1G burst holds the reset off
    input logic [1:0]      i_seen1g,    // first starts decided in 1G windows
    input logic [1:0][1:0] i_seen1g_id,

    // Expected-arrival list
    input  logic i_win_valid,
    input  win_t i_win,
    output logic o_win_pop,
    output logic o_win_open,   // a popped window is held

    // Burst commands to the aligner
    output logic o_start,
    output logic [7:0] o_start_shift,
    output logic [1:0] o_start_id,
    output burst_tag_t o_start_tag,
    output logic o_close,
    output logic [1:0] o_close_id,
    output logic [2:0] o_close_over,  // fifths that the closing word starts past the close, 1 to 4

    output logic  o_missed_valid,
    output llid_t o_missed_llid,
    output logic  o_pma_rx_reset,
    output logic  o_rate1g,

    // Windows popped, for the 1G slots
    output logic o_take1g,
    output win_t o_take_win,

    output logic o_evt_ok,
    output logic o_evt_missed,
    output logic o_evt_unexpected,
    output logic o_evt_dereg,
    output logic o_evt_collision,
    output llid_t o_evt_llid  // window of o_evt_ok or o_evt_dereg
);

  // The head is taken into the local queue this long before its earliest
  // delimiter, so that the list's read latency after a pop never hides it.
  localparam tq_t POP_LEAD_TQ = 32'd4;
  localparam int RX_RESET_CYCLES = 8;

  typedef struct packed {
    logic       valid;
    logic [1:0] id;
    llid_t      llid;
    logic       disc;
    logic       cancelled;
    tq_t        acc_lo;      // earliest delimiter accepted, whole TQ
    tq_t        acc_hi;      // latest delimiter accepted, on the TQ boundary
    tq_t        close;       // window end plus tolerance
    tq_t        reset_at;    // receiver reset time
    logic       got_bd;      // a delimiter or first start landed in it
    logic       reset_done;
    logic       rate_1g;
    logic [1:0] id1g;        // slot id on the 1G receiver's arm port
  } slot_t;

  function automatic logic at_or_after(input tq_t a, input tq_t b);
    return !tq_before(a, b);
  endfunction

  // Delimiter time inside [lo, hi], with hi on the TQ boundary
  function automatic logic in_zone(input ltime_t t, input tq_t lo, input tq_t hi);
    logic on_boundary;
    on_boundary = t.fifth == '0 && t.lbit == '0;
    return at_or_after(t.tq, lo) && (tq_before(t.tq, hi) || (t.tq == hi && on_boundary));
  endfunction

  // Word start strictly past a whole-TQ time
  function automatic logic past(input time_t t, input tq_t limit);
    return tq_diff(t.tq, limit) > 0 || (t.tq == limit && t.fifth != '0);
  endfunction

  function automatic slot_t slot_load(input win_t w, input tq_t win_tol, input tq_t reset_lead,
                                      input logic [1:0] id, input logic [1:0] id1g,
                                      input logic reset_done);
    slot_t s;
    s.valid      = 1'b1;
    s.id         = id;
    s.llid       = w.llid;
    s.disc       = w.disc;
    s.cancelled  = w.cancelled;
    s.acc_lo     = w.disc ? w.start - win_tol : w.bd - win_tol;
    s.acc_hi     = w.disc ? w.stop + win_tol : w.bd + win_tol;
    s.close      = w.stop + win_tol;
    s.reset_at   = w.start - reset_lead;
    s.got_bd     = 1'b0;
    s.reset_done = reset_done;
    s.rate_1g    = w.rate_1g;
    s.id1g       = id1g;
    return s;
  endfunction

  tq_t  tol;
  tq_t  lead;
  logic run;
  win_t head;

  assign tol  = tq_t'(i_cfg.win_tol);
  assign lead = tq_t'(i_cfg.rx_reset_lead);
  assign run  = !i_sweep_busy;

  // Without the 1G path every window is a 10G one
  always_comb begin
    head = i_win;
    head.rate_1g = US1G_EN && i_win.rate_1g;
  end

  // RATE AND SEARCH GATE
  // The search examines a word only at 10G and outside a pulse that brings
  // the rate down from 1G, because the 1G receiver still reports on the
  // words before that pulse. Each word's flag follows it to the hit stage.
  localparam int HIT_DELAY = 4;

  logic rate_r;
  logic fall_pulse_r;
  logic examine;
  logic [HIT_DELAY-1:0] examine_pipe_r;

  assign examine = !rate_r && !(o_pma_rx_reset && fall_pulse_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) examine_pipe_r <= '1;
    else examine_pipe_r <= {examine_pipe_r[HIT_DELAY-2:0], examine};
  end

  assign o_rate1g = rate_r;

  // LOCAL QUEUE
  // Slot 0 is the older window. A window leaves slot 0 when the stream passes
  // its end plus tolerance, and the head joins when its delimiter zone is near.
  slot_t slot_r[2];
  slot_t slot_nxt[2];
  logic [1:0] next_id_r;
  logic [1:0] next_id1g_r;
  logic head_reset_done_r;
  logic pop_r;
  logic pop_due_r;
  logic close0;
  logic [1:0] match;
  logic take;
  logic hit;

  assign o_win_pop = pop_r;
  assign take = pop_r && i_win_valid;
  assign close0 = run && slot_r[0].valid && past(i_word_time, slot_r[0].close);
  assign hit = run && i_hit && examine_pipe_r[HIT_DELAY-1];
  assign o_take1g = take && head.rate_1g;
  assign o_take_win = head;

  // Zones never overlap, so at most one slot matches. A delimiter never
  // matches a 1G window.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      match[s] = slot_r[s].valid && !slot_r[s].rate_1g &&
          in_zone(i_bd_time, slot_r[s].acc_lo, slot_r[s].acc_hi);
    end
  end

  // A first start decided in a 1G window leaves its pulse out from now on
  logic [1:0] seen1g;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      seen1g[s] = slot_r[s].valid && slot_r[s].rate_1g
          && ((i_seen1g[0] && slot_r[s].id1g == i_seen1g_id[0])
          || (i_seen1g[1] && slot_r[s].id1g == i_seen1g_id[1]));
    end
  end

  // DELIMITER DECISION
  logic  sel;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t matched;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  dereg;
  logic  refused;
  logic  accept;

  assign sel = !match[0];
  assign matched = slot_r[sel];
  assign dereg = !matched.disc && !i_llid_active[matched.llid];
  assign refused = matched.cancelled || (!matched.disc && matched.got_bd);
  assign accept = hit && match != '0 && !dereg && !refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_start          <= 1'b0;
      o_start_shift    <= '0;
      o_start_id       <= '0;
      o_start_tag      <= '0;
      o_evt_ok         <= 1'b0;
      o_evt_unexpected <= 1'b0;
      o_evt_dereg      <= 1'b0;
      o_evt_llid       <= '0;
    end else begin
      o_start          <= accept;
      o_evt_ok         <= accept;
      o_evt_unexpected <= hit && (match == '0 || (!dereg && refused));
      o_evt_dereg      <= hit && match != '0 && dereg;
      o_evt_llid       <= matched.llid;
      if (accept) begin
        o_start_shift <= i_shift;
        o_start_id <= matched.id;
        o_start_tag <= '{
            llid: matched.llid,
            disc: matched.disc,
            bd_time: i_bd_time,
            seed: i_cfg.us_seed
        };
      end
    end
  end

  // RECEIVER RESET
  // One pulse per window, for the oldest window whose pulse is still owed.
  // The head may still fire in the cycle of its pop, because it reaches its
  // slot only in the next cycle. It then enters the slot with its pulse done.
  typedef enum logic [1:0] {
    TARGET_NONE  = 2'd0,
    TARGET_SLOT0 = 2'd1,
    TARGET_SLOT1 = 2'd2,
    TARGET_HEAD  = 2'd3
  } target_e;

  target_e rx_target;
  tq_t rx_reset_at;
  logic rx_rate;
  logic rx_fire;
  logic head_fire;
  logic [3:0] rx_count_r;
  logic head_seen_r;  // head shown for a cycle, so its fields are settled
  tq_t head_reset_at_r;  // the head's receiver reset time, valid with head_seen_r
  logic head_rate_r;
  logic [1:0] owed;

  // A window whose burst has landed keeps no pulse, unless its rate differs
  // from the one in use
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      owed[s] = slot_r[s].valid && !slot_r[s].reset_done
          && !((slot_r[s].got_bd || seen1g[s]) && slot_r[s].rate_1g == rate_r);
    end
  end

  always_comb begin
    rx_target   = TARGET_NONE;
    rx_reset_at = '0;
    rx_rate     = 1'b0;
    if (owed[0]) begin
      rx_target   = TARGET_SLOT0;
      rx_reset_at = slot_r[0].reset_at;
      rx_rate     = slot_r[0].rate_1g;
    end else if (owed[1]) begin
      rx_target   = TARGET_SLOT1;
      rx_reset_at = slot_r[1].reset_at;
      rx_rate     = slot_r[1].rate_1g;
    end else if (i_win_valid && head_seen_r && !head_reset_done_r) begin
      rx_target   = TARGET_HEAD;
      rx_reset_at = head_reset_at_r;
      rx_rate     = head_rate_r;
    end
  end

  // The pulse is registered, so it is decided on the next cycle's time. Four
  // fifths carry into the TQ unless the fraction is zero.
  tq_t  next_tq;
  logic rx_due;

  assign next_tq = i_now.tq + tq_t'(i_now.fifth != '0);
  assign rx_due = at_or_after(next_tq, rx_reset_at);
  assign rx_fire = run && rx_target != TARGET_NONE && rx_count_r == '0 && !i_busy && !o_start
      && !i_hold1g && rx_due;
  assign head_fire = rx_fire && rx_target == TARGET_HEAD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_count_r        <= '0;
      head_reset_done_r <= 1'b0;
      head_seen_r       <= 1'b0;
      head_reset_at_r   <= '0;
      head_rate_r       <= 1'b0;
      rate_r            <= 1'b0;
      fall_pulse_r      <= 1'b0;
    end else begin
      head_seen_r <= i_win_valid && !pop_r;
      head_reset_at_r <= i_win.start - lead;
      head_rate_r <= head.rate_1g;
      if (rx_fire) begin
        rate_r       <= rx_rate;
        fall_pulse_r <= rate_r && !rx_rate;
      end
      if (rx_fire) rx_count_r <= 4'(RX_RESET_CYCLES);
      else if (rx_count_r != '0) rx_count_r <= rx_count_r - 1'b1;
      if (take) head_reset_done_r <= 1'b0;
      else if (head_fire) head_reset_done_r <= 1'b1;
    end
  end

  assign o_pma_rx_reset = rx_count_r != '0;

  // QUEUE UPDATE
  always_comb begin
    slot_t incoming;
    incoming = slot_load(head, tol, lead, next_id_r, next_id1g_r, head_reset_done_r || head_fire);
    slot_nxt = slot_r;

    if ((hit && match[0]) || seen1g[0]) slot_nxt[0].got_bd = 1'b1;
    if ((hit && match[1]) || seen1g[1]) slot_nxt[1].got_bd = 1'b1;

    // A pulse for a later window ends every older claim, so a window passed
    // over by the leave-out rule never fires after the rate has moved on
    if (rx_fire) begin
      slot_nxt[0].reset_done = 1'b1;
      if (rx_target != TARGET_SLOT0) slot_nxt[1].reset_done = 1'b1;
    end

    if (close0) begin
      slot_nxt[0] = slot_nxt[1];
      slot_nxt[1] = '0;
    end
    if (take) begin
      if (!slot_nxt[0].valid) slot_nxt[0] = incoming;
      else slot_nxt[1] = incoming;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r[0]   <= '0;
      slot_r[1]   <= '0;
      next_id_r   <= '0;
      next_id1g_r <= '0;
    end else begin
      slot_r[0] <= slot_nxt[0];
      slot_r[1] <= slot_nxt[1];
      if (take) next_id_r <= next_id_r + 1'b1;
      if (o_take1g) next_id1g_r <= next_id1g_r + 1'b1;
    end
  end

  // POP TIMING
  // The pop is registered, so a head seen in the cycle of a pop is the one
  // leaving and must not start another. A unicast window shorter than its
  // burst overhead is popped from its end, because timing it from the
  // delimiter would show the next window after that one's pulse came due.
  logic queue_room;
  tq_t  pop_time;
  logic start_reached;
  logic bd_reached;
  logic end_reached;
  logic pop_reached;

  assign queue_room = !slot_r[1].valid;
  assign pop_time = i_word_time.tq + POP_LEAD_TQ + tol;
  assign start_reached = at_or_after(pop_time, i_win.start);
  assign bd_reached = at_or_after(pop_time, i_win.bd);
  assign end_reached = at_or_after(pop_time, i_win.stop);
  assign pop_reached = i_win.disc ? start_reached : bd_reached || end_reached;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_due_r <= 1'b0;
      pop_r     <= 1'b0;
    end else begin
      pop_due_r <= i_win_valid && !pop_r && pop_reached;
      pop_r     <= run && i_win_valid && !pop_r && pop_due_r && queue_room;
    end
  end

  assign o_win_open = slot_r[0].valid;

  // MISSED AND CLOSED WINDOWS
  logic missed;

  assign missed = close0 && !slot_r[0].rate_1g && !slot_r[0].disc && !slot_r[0].cancelled
      && !slot_r[0].got_bd && !(hit && match[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_close        <= 1'b0;
      o_close_id     <= '0;
      o_close_over   <= '0;
      o_missed_valid <= 1'b0;
      o_missed_llid  <= '0;
      o_evt_missed   <= 1'b0;
    end else begin
      o_close        <= close0;
      o_close_id     <= slot_r[0].id;
      o_close_over   <= (i_word_time.tq == slot_r[0].close) ? i_word_time.fifth : 3'd4;
      o_missed_valid <= missed;
      o_missed_llid  <= slot_r[0].llid;
      o_evt_missed   <= missed;
    end
  end

  // SIGNAL DETECT WITHOUT DELIMITER
  // Counted when signal detect falls inside an open discovery window and no
  // delimiter was seen while it was high.
  logic sd_r;
  logic sd_bd_r;
  logic disc_open;
  logic word_hit;

  assign word_hit = i_hit && examine_pipe_r[HIT_DELAY-1];

  assign disc_open = slot_r[0].valid && slot_r[0].disc && !slot_r[0].rate_1g && at_or_after(
      i_word_time.tq, slot_r[0].acc_lo
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sd_r            <= 1'b0;
      sd_bd_r         <= 1'b0;
      o_evt_collision <= 1'b0;
    end else begin
      sd_r            <= i_sd;
      o_evt_collision <= run && examine && sd_r && !i_sd && !sd_bd_r && !word_hit && disc_open;
      if (i_sd && !sd_r) sd_bd_r <= word_hit;
      else if (word_hit) sd_bd_r <= 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  tq_t  last_stop_r;
  logic popped_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_stop_r  <= '0;
      popped_any_r <= 1'b0;
    end else if (take) begin
      last_stop_r  <= i_win.stop;
      popped_any_r <= 1'b1;
    end
  end

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_pop |-> i_win_valid)
  else $error("bat_us_sync_win: pop with no head");

  a_pop_time_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && popped_any_r |-> at_or_after(
      i_win.start, last_stop_r
  ))
  else $error("bat_us_sync_win: window popped out of time order");

  a_queue_compact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r[1].valid |-> slot_r[0].valid)
  else $error("bat_us_sync_win: newer slot filled before the older");

  a_zones_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(match[0] && match[1]))
  else $error("bat_us_sync_win: delimiter in two windows");

  a_no_take_into_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !slot_r[1].valid || close0)
  else $error("bat_us_sync_win: window taken into a full queue");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_evt_ok, o_evt_unexpected, o_evt_dereg}
  ))
  else $error("bat_us_sync_win: delimiter with more than one outcome");

  a_open_is_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_open == (slot_r[0].valid || slot_r[1].valid))
  else $error("bat_us_sync_win: open flag disagrees with the held windows");

  a_open_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> o_win_open)
  else $error("bat_us_sync_win: window taken but not shown open");

  a_rx_reset_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_pma_rx_reset
  ) |-> o_pma_rx_reset [* RX_RESET_CYCLES] ##1 !o_pma_rx_reset)
  else $error("bat_us_sync_win: receiver reset pulse is not 8 cycles");
`endif

endmodule
