// Unit testbench of bat_dba: every pass's grants against the allocation model.
module tb_dba;
  import bat_pkg::*;
  import tb_dba_pkg::*;

  localparam int PASS_BOUND = 1582;  // cycles from a boundary to the last request offered, ready high
  localparam int ERRORS_MAX = 30;
  localparam int DRAIN_TQ = 200;
  localparam int RTT_MAX = 12509;
  localparam int PASS_TQ = 3277;  // 4,096 cycles to offer a pass's requests
  localparam longint TIMEOUT_CLAMP = (64'd1 << 27) - (64'd1 << 14);
  localparam int CYCLE_MIN = 15625;
  localparam int CYCLE_MAX = 125000;
  localparam int RATE_MAX = 32767;
  localparam int LEN_MAX = 65535;  // longest single grant
  localparam int SCAN_CYCLES = LLID_N;
  localparam int RPT_QUIET = 8;  // cycles without a REPORT taken after which the FIFO is empty
  localparam int ROUNDS_N = 5;  // excess rounds that gave capacity, 0 to 4
  localparam int EXACT_LEAD_TQ = 24;  // inputs held still this long before an exact-capacity boundary
  localparam longint WATCHDOG_CYCLES = 400_000;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic rst_n;
  cfg_t cfg;
  time_t now;
  logic sweep_busy;
  llid_t sweep_addr;
  logic [LLID_N-1:0] registered;
  logic [LLID_N-1:0] rate_1g;
  logic [LLID_N-1:0] fec_1g;
  logic cfg_wr_valid;
  llid_cfg_wr_t cfg_wr;
  logic rpt_valid;
  report_wr_t rpt;
  logic rpt_ready;
  tq_t horizon;
  logic req_valid;
  grant_req_t req;
  logic req_ready;
  dba_status_t status;
  logic [31:0] passes_count;
  logic [31:0] rpt_drop_count;
  logic overload;

  bat_dba u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_sweep_addr     (sweep_addr),
      .i_llid_registered(registered),
      .i_llid_rate_1g   (rate_1g),
      .i_llid_fec       (fec_1g),
      .i_cfg_wr_valid   (cfg_wr_valid),
      .i_cfg_wr         (cfg_wr),
      .i_rpt_valid      (rpt_valid),
      .i_rpt            (rpt),
      .o_rpt_ready      (rpt_ready),
      .i_horizon        (horizon),
      .o_req_valid      (req_valid),
      .o_req            (req),
      .i_req_ready      (req_ready),
      .o_status         (status),
      .o_passes         (passes_count),
      .o_rpt_drop       (rpt_drop_count),
      .o_overload       (overload)
  );

  // RUN STATE
  string test_name;
  longint cycle;
  int errors;
  logic [63:0] rng_state;
  tq_t time_start;

  // STIMULUS CONTROLS
  bit stim_on;
  int cycle_lo;
  int cycle_hi;
  int active_n;
  llid_t active[LLID_N];
  int rpt_pm;  // chances per thousand cycles
  int rpt_read_pm;  // REPORTs aimed at the scan's read of their LLID
  int cfg_pm;
  int reg_pm;
  int dereg_held_pm;
  int edge_pct;  // passes with writes and registrations around the boundary
  int ready_pct;
  bit horizon_moving;
  int horizon_bump;  // chances in 10,000 cycles
  bit cfg_in_pass_only;
  bit big_rates;
  bit active_only;  // every random input names an LLID in use
  int overload_pct;  // passes whose horizon takes capacity away
  int poll_short_pct;
  int big_report_pct;
  int split_edges;
  int exact_pct;  // passes whose capacity meets one of the pass's comparisons exactly
  bit cfg_fixed;  // latched values change only where a test sets them
  bit vary_1g;  // the 1G overheads change with the other latched values
  int rate_pm;  // rate changes of LLIDs that are not REGISTERED

  // PASS STATE
  bit pass_open;
  bit pass_ended;
  bit first_pending;
  bit counters_checked;
  bit edge_pass;
  int edge_offset;  // the cycle around the boundary that gets a write, -1 to 1
  longint pass_start;
  tq_t pass_start_tq;
  longint pass_end;  // first cycle with BUSY low again
  longint last_take;
  longint pulse_cycle;
  logic end_overload;
  logic [31:0] end_passes;
  logic [31:0] before_end_passes;
  longint stall_count;
  longint offer_cycle;
  longint offer_stall;
  bit offer_held;
  grant_req_t offer_req;
  int pulses;
  int pass_requests;
  int pass_withdrawn;
  int pass_start_llid;
  tq_t next_target;
  int boundaries;
  longint cfg_change_at;
  tq_t next_free;
  bit exact_next;
  bit exact_set;
  int pass_len[LLID_N];  // TQ taken for each LLID in the open pass
  int pass_count[LLID_N];
  bit split_open;
  grant_req_t split_first;

  // INPUT HISTORY
  logic [LLID_N-1:0] reg_seen;
  logic [LLID_N-1:0] reg_prev;
  logic [LLID_N-1:0] reg_in_pass;  // registration changed after the boundary
  longint rpt_accepted[LLID_N];
  longint rpt_any;
  longint rpt_offered;
  longint cfg_last;
  int cfg_last_llid;
  int rtt[LLID_N];
  int init_writes[$];
  logic [LLID_N-1:0] reg_next;  // registrations that a test sequence sets
  logic [LLID_N-1:0] rate_seen;
  logic [LLID_N-1:0] fec_seen;
  logic [LLID_N-1:0] rate_next;
  logic [LLID_N-1:0] fec_next;

  // DIRECTED INPUTS
  typedef struct {
    llid_t llid;
    logic [31:0] value;
  } input_t;
  input_t cfg_queue[$];
  input_t rpt_queue[$];
  bit jump_pending;  // moves localTime forward in one step
  tq_t jump_to;
  bit force_rpt;
  bit force_live;
  llid_t force_llid;

  // FIGURES
  int passes_checked;
  int passes_overload;
  int passes_empty;
  int passes_timed;
  int requests_checked;
  int splits_seen;
  int capped_seen;
  int polled_seen;
  int left_out_total;
  int rounds_seen[ROUNDS_N];
  int resets_done;
  int resets_in_pass;
  int rpt_taken;
  int rpt_dropped;
  int rpt_aimed;
  int cfg_writes;
  int cfg_writes_in_pass;
  int edge_writes;
  int edge_regs;
  int reg_toggles;
  int reg_toggles_in_pass;
  int held_deregs;
  int withdrawn_seen;
  int wraps_in_pass;
  int exact_seen[EDGE_N];
  longint length_max;
  longint rpt_wait_max;
  int split_pairs;
  int reused_seen;
  int aged_seen;
  int trimmed_alone;  // overloaded passes whose only cause was a capped first LLID
  int directed_checks;
  int served_1g_seen;
  int splits_1g_seen;
  int held_1g_seen;
  int rate_changes;

  // PRNG
  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + rnd() % (hi - lo + 1);
  endfunction

  function automatic bit chance_pm(int per_mille);
    return int'(rnd() % 1000) < per_mille;
  endfunction

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ERRORS_MAX) $display("ERROR tb_dba: %s (cycle %0d)", msg, cycle);
  endfunction

  // TIME AND SWEEP
  function automatic time_t time_next(input time_t t);
    time_t r;
    if (t.fifth >= 3'd1) begin
      r.fifth = t.fifth - 3'd1;
      r.tq    = t.tq + 1;
    end else begin
      r.fifth = 3'd4;
      r.tq    = t.tq;
    end
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      now.tq     <= time_start;
      now.fifth  <= '0;
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
    end else begin
      if (jump_pending) begin
        now.tq <= jump_to;
        now.fifth <= '0;
      end else begin
        now <= time_next(now);
      end
      if (sweep_busy) begin
        sweep_addr <= sweep_addr + 1'b1;
        if (sweep_addr == 8'hFF) sweep_busy <= 1'b0;
      end
    end
  end

  // RANDOM VALUES
  function automatic logic [31:0] random_rates();
    int unsigned max_rate;
    int unsigned guaranteed;
    bit enable;
    enable = rnd() % 100 < 92;
    case (rnd() % 10)
      0: max_rate = 0;
      1, 2, 3, 4: max_rate = rnd_range(1, 64);
      5, 6, 7: max_rate = rnd_range(65, 2000);
      default: max_rate = rnd_range(2001, RATE_MAX);
    endcase
    case (rnd() % 10)
      0, 1: guaranteed = 0;
      2, 3, 4, 5, 6: guaranteed = rnd() % (max_rate + 1);
      7: guaranteed = (max_rate + rnd_range(1, 100)) % (RATE_MAX + 1);
      default: guaranteed = rnd() % (RATE_MAX + 1);
    endcase
    if (big_rates) begin
      max_rate   = RATE_MAX - rnd() % 64;
      guaranteed = (rnd() % 2 == 0) ? max_rate : rnd() % (RATE_MAX + 1);
    end
    return {enable, 15'(max_rate), 1'b0, 15'(guaranteed)};
  endfunction

  function automatic logic [31:0] random_bytes();
    if (int'(rnd() % 100) < big_report_pct) return rnd_range(1_000_000, 4_500_000);
    case (rnd() % 20)
      0: return 0;
      1, 2, 3, 4, 5, 6, 7, 8: return rnd_range(64, 2000);
      9, 10, 11, 12, 13, 14: return rnd_range(2001, 30_000);
      15, 16: return rnd_range(30_001, 600_000);
      17: return rnd_range(600_001, 4_500_000);
      18: return rnd();
      default: return 32'(16 * rnd_range(0, 40)) + 32'(rnd() % 3) - 32'd1;
    endcase
  endfunction

  function automatic llid_t pick_llid();
    if (!active_only && rnd() % 10 == 0) return llid_t'(rnd());
    return active[rnd()%active_n];
  endfunction

  // CONFIGURATION
  task automatic config_defaults();
    cfg = '0;
    cfg.olt_mac       = 48'h0000_02BA_0000_0001;
    cfg.laser_on      = 16'd32;
    cfg.laser_off     = 16'd32;
    cfg.sync_time     = 16'd50;
    cfg.guard         = 16'd4;
    cfg.win_tol       = 8'd2;
    cfg.bd_tol        = 4'd4;
    cfg.gate_lead     = 16'd625;
    cfg.disc_period   = 32'd1_000_000;
    cfg.disc_len      = 16'd200;
    cfg.onu_timeout   = 32'd3_125_000;
    cfg.ack_len       = 16'd100;
    cfg.rx_reset_lead = 16'd16;
    cfg.us_seed       = '1;
    cfg.dba_cycle     = 17'd62500;
    cfg.dba_poll      = 32'd312_500;
  endtask

  // Values latched at a boundary; each pass period gets one random change
  function automatic cfg_t random_config(input cfg_t base);
    cfg_t c;
    c = base;
    c.dba_cycle = 17'(rnd_range(cycle_lo, cycle_hi));
    c.dba_poll = (int'(rnd() % 100) < poll_short_pct) ? rnd_range(0, 8 * 2048) : rnd_range(20_000, 400_000);
    c.onu_timeout = (rnd() % 4 == 0) ? rnd_range(8192, 100_000) : 32'd3_125_000;
    // Thresholds past the 16-bit stamp and around the timeout clamp
    case (rnd() % 16)
      0: c.dba_poll = rnd();
      1: c.dba_poll = 32'd1 << 27;
      2: c.onu_timeout = rnd();
      3: c.onu_timeout = 32'(TIMEOUT_CLAMP) + rnd_range(0, 16_384) - 32'd8192;
      default: ;
    endcase
    c.gate_lead = 16'(rnd_range(300, 3000));
    // A lead in use past GATE_LEAD + 12,703 TQ sets H0 by its own term
    case (rnd() % 4)
      0: c.rx_reset_lead = 16'(rnd_range(32'(c.gate_lead) + 12_700, 65_535));
      1: c.rx_reset_lead = 16'(32'(c.gate_lead) + 12_703 + rnd_range(0, 1));
      default: c.rx_reset_lead = 16'(rnd_range(7, 262));
    endcase
    if (rnd() % 3 == 0) begin
      c.laser_on  = 16'(rnd_range(0, 200));
      c.sync_time = 16'(rnd_range(0, 200));
    end else begin
      c.laser_on  = 16'd32;
      c.sync_time = 16'd50;
    end
    c.laser_off = 16'(rnd_range(4, 64));
    c.guard     = 16'(rnd_range(0, 16));
    if (vary_1g) begin
      case (rnd() % 4)
        0: {c.laser_on_1g, c.sync_time_1g} = {16'd16383, 16'd16383};
        1: {c.laser_on_1g, c.sync_time_1g} = {16'(rnd_range(0, 16383)), 16'(rnd_range(4, 16383))};
        default: {c.laser_on_1g, c.sync_time_1g} = {16'(rnd_range(0, 200)), 16'(rnd_range(4, 200))};
      endcase
      c.laser_off_1g = 16'(rnd_range(0, 100));
    end
    return c;
  endfunction

  // max(GATE_LEAD + 200 + 12509, LEAD + 6) + 3277, with LEAD as cfg_t carries it
  function automatic int unsigned h0_of(input cfg_t c);
    int unsigned arrival;
    arrival = int'(c.gate_lead) + DRAIN_TQ + RTT_MAX;
    if (int'(c.rx_reset_lead) + 6 > arrival) arrival = int'(c.rx_reset_lead) + 6;
    return arrival + PASS_TQ;
  endfunction

  function automatic tq_t random_horizon(input cfg_t c);
    int unsigned h0;
    int unsigned want;
    h0 = h0_of(c);
    if (int'(rnd() % 100) >= overload_pct) return (rnd() % 2 == 0) ? 0 : rnd_range(0, h0);
    // With large rates, a capacity that caps the first grant at either side
    // of the split threshold
    if (big_rates && rnd() % 2 == 0) begin
      split_edges++;
      want = 32'(LEN_MAX) + int'(c.laser_off) + int'(c.guard) + ((split_edges % 4 == 3) ? 2 : split_edges % 2);
      return tq_t'(h0 + int'(c.dba_cycle) - want);
    end
    // Capacity between none and a little under the cycle
    want = rnd_range(0, int'(c.dba_cycle));
    if (rnd() % 8 == 0) want = 0;
    return tq_t'(h0 + int'(c.dba_cycle) - want + rnd() % 3);
  endfunction

  // A REPORT that may not have been dequeued yet; its LLID's registration is
  // left alone so that the drop decision is known
  function automatic bit rpt_unsettled(input llid_t llid);
    if (rpt_valid && rpt.llid == llid) return 1'b1;
    return rpt_accepted[llid] >= 0 && cycle - rpt_accepted[llid] <= longint'(RPT_QUIET);
  endfunction

  // PASSES
  task automatic open_pass();
    pass_open = 1'b1;
    pass_ended = 1'b0;
    pass_start = cycle;
    pass_start_tq = now.tq;
    pass_start_llid = int'(bm_dpi_dba_stat(STAT_NEXT_START));
    counters_checked = 1'b0;
    pulses = 0;
    pulse_cycle = -1;
    stall_count = 0;
    pass_requests = 0;
    pass_withdrawn = 0;
    last_take = -1;
    reg_in_pass = '0;
    split_open = 1'b0;
    for (int i = 0; i < LLID_N; i++) begin
      pass_len[i]   = 0;
      pass_count[i] = 0;
    end
    edge_pass = int'(rnd() % 100) < edge_pct;
    edge_offset = int'(rnd() % 3) - 1;
    if (status.busy) fail("DBA_STATUS.BUSY set in a boundary cycle");
    bm_dpi_dba_overheads_1g(int'(cfg.laser_on_1g), int'(cfg.laser_off_1g), int'(cfg.sync_time_1g));
    bm_dpi_dba_boundary(cycle, int'(cfg.dba_cycle), int'(cfg.laser_on), int'(cfg.laser_off), int'(cfg.sync_time),
                        int'(cfg.guard), int'(cfg.gate_lead), int'(cfg.dba_poll), int'(cfg.onu_timeout),
                        int'(horizon), int'(now.tq), int'(cfg.rx_reset_lead));
    next_target = now.tq + tq_t'(cfg.dba_cycle);
    boundaries++;
    cfg_change_at = cycle + longint'(rnd_range(SCAN_CYCLES + 40, CYCLE_MIN));
    exact_next = int'(rnd() % 100) < exact_pct;
    exact_set = 1'b0;
  endtask

  // Sets the horizon so that the next pass's capacity is one of the values
  // at which the pass compares exactly, give or take one TQ. The inputs are
  // then held still up to the boundary.
  task automatic set_exact_capacity();
    int which;
    longint target;
    longint over;
    tq_t h;
    which = int'(rnd() % EDGE_N);
    target = bm_dpi_dba_edge_capacity(int'(cfg.dba_cycle), int'(cfg.laser_on), int'(cfg.laser_off),
                                      int'(cfg.sync_time), int'(cfg.guard), int'(cfg.gate_lead), int'(cfg.dba_poll),
                                      int'(cfg.onu_timeout), int'(next_target), int'(cfg.rx_reset_lead), which);
    exact_set = 1'b1;
    if (target < 0) return;
    target = target + longint'(rnd() % 3) - 1;
    if (target < 0 || target > longint'(cfg.dba_cycle)) return;
    over = longint'(cfg.dba_cycle) - target;
    h = tq_t'(longint'(h0_of(cfg)) + over);
    if (horizon_moving) next_free = next_target + h;
    else horizon <= h;
    exact_seen[which]++;
  endtask

  // At the pass end BUSY falls and, in the same cycle, DBA_PASSES counts the
  // pass, OVERLOAD takes its result and the overload pulse comes. The pass
  // ends the cycle after its last request is taken.
  task automatic close_pass(input bit cut);
    bit partial;
    bit matched;
    bit left;
    string outcome;
    int served;
    int rounds;
    partial = cut && !pass_ended;
    if (!cut && !pass_ended) fail($sformatf("pass from cycle %0d still running at the next boundary", pass_start));
    if (pulses > 1) fail($sformatf("%0d overload pulses in the pass from cycle %0d", pulses, pass_start));
    matched = bm_dpi_dba_close(pass_ended ? pass_end - 1 : cycle - 1, pulses, int'(partial)) != 0;
    if (!matched) fail($sformatf("pass %0d from cycle %0d does not match the model", passes_checked + 1, pass_start));
    if (!partial) begin
      passes_checked++;
      left = bm_dpi_dba_stat(STAT_OVERLOAD) != 0;
      outcome = left ? "overloaded" : "did not overload";
      if (end_overload !== left)
        fail($sformatf("DBA_STATUS.OVERLOAD %0b at the end of a pass that the model %s", end_overload, outcome));
      if (split_open && !reg_in_pass[split_first.llid])
        fail($sformatf("first half of a split grant for LLID %0d with no second half", split_first.llid));
      if (pulses == 1 && pulse_cycle != pass_end)
        fail($sformatf("overload pulse in cycle %0d, the pass ended in %0d", pulse_cycle, pass_end - 1));
      if (end_passes != before_end_passes + 1 || end_passes != 32'(boundaries))
        fail($sformatf("DBA_PASSES went from %0d to %0d at the end of pass %0d", before_end_passes, end_passes,
                       boundaries));
      if (matched && pass_requests > 0 && pass_withdrawn == 0 && reg_in_pass == '0) begin
        passes_timed++;
        if (pass_end != last_take + 2)
          fail($sformatf("BUSY fell in cycle %0d, the last request was taken in %0d", pass_end, last_take));
      end
      served = int'(bm_dpi_dba_stat(STAT_SERVED));
      rounds = int'(bm_dpi_dba_stat(STAT_ROUNDS));
      passes_overload += int'(left);
      passes_empty += int'(served == 0);
      splits_seen += int'(bm_dpi_dba_stat(STAT_SPLITS));
      capped_seen += int'(bm_dpi_dba_stat(STAT_CAPPED));
      trimmed_alone += int'(bm_dpi_dba_stat(STAT_CAPPED) != 0 && bm_dpi_dba_stat(STAT_LEFT_OUT) == 0);
      reused_seen += int'(bm_dpi_dba_stat(STAT_REUSED));
      aged_seen += int'(bm_dpi_dba_stat(STAT_AGED));
      polled_seen += int'(bm_dpi_dba_stat(STAT_POLLED));
      left_out_total += int'(bm_dpi_dba_stat(STAT_LEFT_OUT));
      served_1g_seen += int'(bm_dpi_dba_stat(STAT_SERVED_1G));
      splits_1g_seen += int'(bm_dpi_dba_stat(STAT_SPLITS_1G));
      held_1g_seen += int'(bm_dpi_dba_stat(STAT_HELD_1G));
      rounds_seen[rounds]++;
      requests_checked += pass_requests;
    end
    pass_open = 1'b0;
  endtask

  task automatic clear_bench();
    pass_open = 1'b0;
    pass_ended = 1'b0;
    first_pending = 1'b0;
    offer_held = 1'b0;
    split_open = 1'b0;
    boundaries = 0;
    reg_seen = '0;
    rate_seen = '0;
    fec_seen = '0;
    reg_in_pass = '0;
    rpt_any = -1;
    cfg_last = -2;
    cfg_last_llid = 0;
    for (int i = 0; i < LLID_N; i++) rpt_accepted[i] = -1;
  endtask

  // A request held back after its LLID was deregistered was offered, so the
  // model must predict it
  task automatic withdrawn(input grant_req_t r);
    bm_dpi_dba_observe(cycle, int'(r.llid), int'(r.len), int'(r.last));
    withdrawn_seen++;
    pass_withdrawn++;
  endtask

  // Placement as bat_grant does it, so the horizon moves as in the block
  task automatic place_window(input grant_req_t r);
    tq_t earliest;
    earliest = now.tq + tq_t'(cfg.gate_lead) + tq_t'(rtt[r.llid]) + tq_t'(DRAIN_TQ);
    if (tq_diff(now.tq + tq_t'(cfg.rx_reset_lead) + 6, earliest) > 0)
      earliest = now.tq + tq_t'(cfg.rx_reset_lead) + 6;
    if (tq_diff(earliest, next_free) > 0) next_free = earliest;
    if (rate_1g[r.llid]) next_free = next_free + tq_t'(r.len) + tq_t'(cfg.laser_off_1g) + tq_t'(cfg.guard);
    else next_free = next_free + tq_t'(r.len) + tq_t'(cfg.laser_off) + tq_t'(cfg.guard);
  endtask

  // A split grant is two requests back to back, the first with last clear
  // and at most 1 TQ longer. The second may be dropped only when the LLID's
  // registration changed in the pass.
  task automatic check_split(input grant_req_t r);
    if (split_open) begin
      if (r.llid == split_first.llid && r.last && (int'(split_first.len) - int'(r.len)) inside {0, 1})
        split_pairs++;
      else if (!reg_in_pass[split_first.llid])
        fail($sformatf("split grant for LLID %0d of %0d TQ followed by LLID %0d, %0d TQ, last %0b",
                       split_first.llid, split_first.len, r.llid, r.len, r.last));
      split_open = 1'b0;
    end
    if (!r.last) begin
      split_open  = 1'b1;
      split_first = r;
    end
  endtask

  // MONITOR
  // Reads every port in the cycle that just ended and reports the inputs to
  // the model with that cycle number.
  task automatic monitor();
    int kept;
    if (!rst_n) begin
      if (pass_open) begin
        resets_in_pass += int'(!pass_ended);
        close_pass(1'b1);
      end
      bm_dpi_dba_reset();
      clear_bench();
      if (rpt_ready) fail("REPORT port ready in reset");
      if (req_valid) fail("request offered in reset");
      reg_prev = registered;
      return;
    end

    if ($isunknown({req_valid, rpt_ready, status, passes_count, rpt_drop_count, overload}))
      fail("unknown value on an output");

    for (int i = 0; i < LLID_N; i++) begin
      if (registered[i] != reg_seen[i]) begin
        bm_dpi_dba_registered(cycle, i, int'(registered[i]));
        if (pass_open && !pass_ended && cycle > pass_start) reg_in_pass[i] = 1'b1;
      end
    end
    reg_seen = registered;
    for (int i = 0; i < LLID_N; i++) begin
      if (rate_1g[i] != rate_seen[i] || fec_1g[i] != fec_seen[i]) begin
        bm_dpi_dba_rate(cycle, i, int'(rate_1g[i]), int'(fec_1g[i]));
        if (registered[i] && pass_open && !pass_ended) fail($sformatf("rate of REGISTERED LLID %0d changed in a pass", i));
      end
    end
    rate_seen = rate_1g;
    fec_seen  = fec_1g;

    // Boundaries
    if (sweep_busy) begin
      first_pending = 1'b1;
      if (req_valid) fail("request offered during the sweep");
      if (rpt_ready) fail("REPORT port ready during the sweep");
      if (overload || status != '0 || passes_count != 0 || rpt_drop_count != 0)
        fail("allocator status not clear during the sweep");
    end else if (first_pending || tq_diff(now.tq, next_target) >= 0) begin
      if (pass_open) close_pass(1'b0);
      open_pass();
      first_pending = 1'b0;
    end else if (pass_open && cycle == pass_start + 1 && !status.busy) begin
      fail("DBA_STATUS.BUSY not set in the cycle after the boundary");
    end

    // Inputs taken in this cycle
    if (cfg_wr_valid) begin
      bm_dpi_dba_cfg(cycle, int'(cfg_wr.llid), int'(cfg_wr.data));
      cfg_writes++;
      cfg_writes_in_pass += int'(pass_open && !pass_ended && cycle != pass_start);
    end
    if (rpt_valid && rpt_ready) begin
      kept = bm_dpi_dba_report(cycle, int'(rpt.llid), int'(rpt.bytes));
      rpt_taken++;
      rpt_dropped += int'(kept == 0);
      rpt_accepted[rpt.llid] = cycle;
      rpt_any = cycle;
      if (cycle - rpt_offered > rpt_wait_max && !sweep_busy) rpt_wait_max = cycle - rpt_offered;
    end else if (!sweep_busy && !rpt_ready && (rpt_any < 0 || cycle - rpt_any > longint'(RPT_QUIET))) begin
      fail("REPORT port not ready with its FIFO empty");
    end

    // Requests
    if (req_valid) begin
      if ($isunknown(req)) begin
        fail("unknown request");
      end else begin
        if (!pass_open || pass_ended) fail($sformatf("request for LLID %0d outside a pass", req.llid));
        if (!registered[req.llid]) fail($sformatf("request for LLID %0d offered while it is not REGISTERED", req.llid));
        if (req.disc) fail("allocator request marked as discovery");
        if (offer_held && req != offer_req) begin
          if (registered[offer_req.llid] && reg_prev[offer_req.llid])
            fail($sformatf("request for LLID %0d changed before it was taken", offer_req.llid));
          else withdrawn(offer_req);
        end
        if (!offer_held || req != offer_req) begin
          offer_cycle = cycle;
          offer_stall = stall_count;
          if (pass_open && offer_cycle - pass_start - offer_stall > longint'(PASS_BOUND))
            fail($sformatf("request offered %0d cycles after the boundary, %0d of them waiting for ready",
                           offer_cycle - pass_start, offer_stall));
          if (pass_open && offer_cycle - pass_start - offer_stall > length_max)
            length_max = offer_cycle - pass_start - offer_stall;
        end
        if (req_ready) begin
          bm_dpi_dba_observe(cycle, int'(req.llid), int'(req.len), int'(req.last));
          check_split(req);
          pass_len[req.llid] += int'(req.len);
          pass_count[req.llid]++;
          pass_requests++;
          last_take  = cycle;
          offer_held = 1'b0;
          if (horizon_moving) place_window(req);
        end else begin
          stall_count++;
          offer_held = 1'b1;
          offer_req  = req;
        end
      end
    end else if (offer_held) begin
      if (registered[offer_req.llid] && reg_prev[offer_req.llid])
        fail($sformatf("request for LLID %0d withdrawn before it was taken", offer_req.llid));
      else withdrawn(offer_req);
      offer_held = 1'b0;
    end

    // Pass end
    if (overload) begin
      if (!pass_open) fail("overload pulse with no pass since the sweep");
      pulses++;
      pulse_cycle = cycle;
    end
    if (pass_open && !pass_ended && cycle > pass_start + 1 && !status.busy) begin
      pass_ended = 1'b1;
      pass_end = cycle;
      end_overload = status.overload;
      end_passes = passes_count;
      if (req_valid) fail("request offered after BUSY fell");
      wraps_in_pass += int'(now.tq[26:0] < pass_start_tq[26:0]);
    end
    if (pass_open && !pass_ended) before_end_passes = passes_count;
    if (pass_ended && status.overload !== end_overload) fail("DBA_STATUS.OVERLOAD changed between passes");
    if (pass_ended && status.busy) fail("DBA_STATUS.BUSY set between passes");

    // Dropped REPORTs once every REPORT has been written
    if (pass_open && pass_ended && !counters_checked && !rpt_valid &&
        (rpt_any < 0 || cycle - rpt_any > longint'(RPT_QUIET))) begin
      counters_checked = 1'b1;
      if (longint'(rpt_drop_count) != bm_dpi_dba_stat(STAT_RPT_DROP))
        fail($sformatf("DBA_RPT_DROP %0d, model %0d", rpt_drop_count, bm_dpi_dba_stat(STAT_RPT_DROP)));
    end

    reg_prev = registered;
  endtask

  // STIMULUS
  // Decides the inputs of the next cycle from the state of this one.
  task automatic stimulate();
    time_t now_next;
    bit sweep_next;
    bit boundary_next;
    bit boundary_after;
    bit edge_now;
    bit edge_write;
    bit frozen;
    bit running;
    bit aimed;
    int read_offset;
    llid_t llid;
    cfg_t cfg_new;

    if (!rst_n) begin
      cfg_wr_valid <= 1'b0;
      rpt_valid    <= force_rpt;
      rpt.llid     <= force_llid;
      rpt.bytes    <= 32'd1000;
      req_ready    <= 1'b0;
      force_live = force_rpt;
      rpt_offered = cycle + 1;
      return;
    end
    now_next = time_next(now);
    sweep_next = sweep_busy && sweep_addr != 8'hFF;
    boundary_next = !sweep_next && (sweep_busy || tq_diff(now_next.tq, next_target) >= 0);
    boundary_after = !sweep_busy && !boundary_next && tq_diff(time_next(now_next).tq, next_target) >= 0;
    running = pass_open && !pass_ended;
    if (stim_on && exact_next && !exact_set && pass_ended && !rpt_valid &&
        tq_diff(next_target, now_next.tq) <= EXACT_LEAD_TQ)
      set_exact_capacity();
    frozen = exact_set;
    edge_now = boundary_next || boundary_after || (pass_open && cycle == pass_start);
    edge_write = edge_pass && (edge_offset == -1 ? boundary_after : edge_offset == 0 ? boundary_next :
                               pass_open && cycle == pass_start);

    req_ready <= int'(rnd() % 100) < ready_pct;

    // Configuration and horizon, once per pass
    if (!cfg_fixed && !sweep_busy && pass_open && cycle == cfg_change_at && tq_diff(next_target, now_next.tq) > 8) begin
      cfg_new = random_config(cfg);
      cfg <= cfg_new;
      if (!horizon_moving) horizon <= random_horizon(cfg_new);
    end
    if (horizon_moving) begin
      // Windows of other sources, a few per allocation cycle
      if (stim_on && !frozen && rnd() % 10_000 < horizon_bump) begin
        if (tq_diff(now_next.tq, next_free) > 0) next_free = now_next.tq;
        next_free = next_free + tq_t'(rnd_range(100, 4000));
      end
      horizon <= tq_diff(next_free, now_next.tq) > 0 ? next_free - now_next.tq : '0;
    end

    // Registrations, some in the cycles around a boundary
    if (stim_on && !sweep_busy && !frozen) begin
      llid = pick_llid();
      if (dereg_held_pm > 0 && offer_held && registered[offer_req.llid] && chance_pm(dereg_held_pm)) begin
        llid = offer_req.llid;
        if (!rpt_unsettled(llid)) begin
          registered[llid] <= 1'b0;
          reg_toggles++;
          reg_toggles_in_pass += int'(running);
          held_deregs++;
        end
      end else if (!rpt_unsettled(llid) && ((chance_pm(reg_pm) && (registered[llid] ? rnd() % 10 < 3 : rnd() % 10 < 9)) ||
                                            (edge_pass && edge_now && rnd() % 2 == 0))) begin
        registered[llid] <= !registered[llid];
        reg_toggles++;
        reg_toggles_in_pass += int'(running);
        edge_regs += int'(edge_now);
      end
    end

    // Rates change only for LLIDs that are not REGISTERED and outside passes,
    // as bat_disc holds them from registration to FREE
    if (stim_on && rate_pm > 0 && !sweep_busy && !frozen && pass_ended && !boundary_next && !boundary_after &&
        chance_pm(rate_pm)) begin
      llid = pick_llid();
      if (!registered[llid] && !reg_next[llid]) begin
        rate_next[llid] = rnd() % 2 == 0;
        fec_next[llid]  = rate_next[llid] && rnd() % 2 == 0;
        rate_1g <= rate_next;
        fec_1g  <= fec_next;
        rate_changes++;
      end
    end

    // REPORTs, each held until taken. Some are aimed at the scan: with the
    // FIFO empty, a REPORT taken in cycle t is written in t + 1, which is just
    // before the read of one LLID and meets the read of the one before it.
    aimed = 1'b0;
    if (rpt_valid && !rpt_ready) begin
      // waiting
    end else if (force_live) begin
      force_live = 1'b0;
      force_rpt  = 1'b0;
      rpt_valid <= 1'b0;
    end else if (rpt_queue.size() != 0 && !sweep_busy) begin
      rpt_valid <= 1'b1;
      rpt.llid  <= rpt_queue[0].llid;
      rpt.bytes <= rpt_queue[0].value;
      void'(rpt_queue.pop_front());
      rpt_offered = cycle + 1;
    end else if (stim_on && !sweep_busy && !frozen && (chance_pm(rpt_pm) || (running && chance_pm(rpt_read_pm)))) begin
      llid = pick_llid();
      read_offset = int'(cycle + 1 - pass_start);
      if (running && read_offset >= 0 && read_offset < SCAN_CYCLES && cycle - rpt_any > 2 && chance_pm(500)) begin
        llid = llid_t'(pass_start_llid + read_offset + int'(rnd() % 2));
        aimed = 1'b1;
      end
      rpt_valid <= 1'b1;
      rpt.llid  <= llid;
      rpt.bytes <= random_bytes();
      rpt_offered = cycle + 1;
      rpt_aimed += int'(aimed);
    end else begin
      rpt_valid <= 1'b0;
    end

    // LLID_CFG writes, at most one every second cycle, some just before, in
    // and after a boundary cycle
    cfg_wr_valid <= 1'b0;
    if (!sweep_busy && !frozen && cycle + 1 - cfg_last >= 2) begin
      if (init_writes.size() != 0) begin
        cfg_wr_valid <= 1'b1;
        cfg_wr.llid  <= llid_t'(init_writes[0]);
        cfg_wr.data  <= random_rates();
        void'(init_writes.pop_front());
        cfg_last = cycle + 1;
      end else if (cfg_queue.size() != 0) begin
        cfg_wr_valid <= 1'b1;
        cfg_wr.llid  <= cfg_queue[0].llid;
        cfg_wr.data  <= cfg_queue[0].value;
        void'(cfg_queue.pop_front());
        cfg_last = cycle + 1;
      end else if (stim_on && ((chance_pm(cfg_pm) && (!cfg_in_pass_only || running && !edge_now)) || edge_write)) begin
        edge_writes += int'(edge_write);
        llid = (rnd() % 3 == 0) ? llid_t'(cfg_last_llid) : pick_llid();
        cfg_wr_valid <= 1'b1;
        cfg_wr.llid  <= llid;
        cfg_wr.data  <= random_rates();
        cfg_last = cycle + 1;
        cfg_last_llid = int'(llid);
      end
    end
  endtask

  always @(posedge clk) begin
    monitor();
    stimulate();
    cycle <= cycle + 1;
  end

  // TEST SEQUENCES
  // With first_report, a REPORT is offered from the first cycle after the
  // reset for an LLID held unregistered, so it must be counted as dropped.
  task automatic apply_reset(input int cycles, input bit first_report);
    rst_n <= 1'b0;
    force_llid = active[0];
    force_rpt  = first_report;
    repeat (cycles) @(posedge clk);
    // New registrations and rates for the LLIDs in use
    reg_next = '0;
    for (int i = 0; i < active_n; i++) begin
      reg_next[active[i]] = rnd() % 10 != 0;
      init_writes.push_back(int'(active[i]));
    end
    if (first_report) reg_next[force_llid] = 1'b0;
    registered <= reg_next;
    next_free = time_start;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic choose_active(input int count);
    bit used[LLID_N];
    int n;
    for (int i = 0; i < LLID_N; i++) used[i] = 1'b0;
    n = 0;
    while (n < count) begin
      int candidate;
      candidate = int'(rnd() % LLID_N);
      if (count == LLID_N) candidate = n;
      if (!used[candidate]) begin
        used[candidate] = 1'b1;
        active[n] = llid_t'(candidate);
        n++;
      end
    end
    active_n = count;
    init_writes.delete();
  endtask

  task automatic run_passes(input int count);
    int goal;
    longint started;
    goal = passes_checked + count;
    started = cycle;
    while (passes_checked < goal) begin
      @(posedge clk);
      if (cycle - started > WATCHDOG_CYCLES * longint'(count))
        $fatal(1, "tb_dba: watchdog, %0d of %0d passes after %0d cycles", passes_checked, goal, cycle - started);
    end
  endtask

  // Runs until a pass is running and a random part of it has gone by
  task automatic wait_in_pass(input int most);
    while (!(pass_open && !pass_ended)) @(posedge clk);
    repeat (rnd_range(1, most)) begin
      if (!(pass_open && !pass_ended)) break;
      @(posedge clk);
    end
  endtask

  task automatic finish_run();
    longint waited;
    stim_on = 1'b0;
    waited  = 0;
    while (!(pass_open && pass_ended && counters_checked) && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (pass_open) close_pass(1'b0);
    repeat (4) @(posedge clk);
    if (passes_count != 32'(boundaries)) fail($sformatf("DBA_PASSES %0d after %0d passes", passes_count, boundaries));
    if (longint'(rpt_drop_count) != bm_dpi_dba_stat(STAT_RPT_DROP))
      fail($sformatf("DBA_RPT_DROP %0d, model %0d", rpt_drop_count, bm_dpi_dba_stat(STAT_RPT_DROP)));
  endtask

  // Passes given a capacity at which a guaranteed or wanted sum is met exactly
  function automatic int exact_met();
    return exact_seen[EDGE_FIRST] + exact_seen[EDGE_GUARANTEED] + exact_seen[EDGE_WANTED];
  endfunction

  // Each test must reach the cases it exists for
  task automatic require(input bit met, input string what);
    if (!met) fail($sformatf("test %s did not reach its case: %s", test_name, what));
  endtask

  // DIRECTED STEPS
  // Each step gives its inputs after a pass has ended, lets them settle and
  // then checks the next pass once it has ended. The pass is compared with
  // the model when the boundary after it closes it.
  function automatic logic [31:0] rates(input int max_rate, input int guaranteed);
    return {1'b1, 15'(max_rate), 1'b0, 15'(guaranteed)};
  endfunction

  function automatic int grant_tq(input int bytes);
    return bm_dpi_dba_grant_tq(bytes, int'(cfg.laser_on), int'(cfg.sync_time));
  endfunction

  function automatic int overhead_tq();
    return int'(cfg.laser_off) + int'(cfg.guard);
  endfunction

  // T1(b) and OG1 as the interface specification writes them
  function automatic int grant_tq_1g(input int bytes, input bit fec);
    return int'(cfg.laser_on_1g) + int'(cfg.sync_time_1g) + (bytes + (fec ? 102 : 84) + 1) / 2;
  endfunction

  function automatic int overhead_tq_1g();
    return int'(cfg.laser_off_1g) + int'(cfg.guard);
  endfunction

  task automatic set_rate(input llid_t llid, input bit is_1g, input bit fec);
    rate_next[llid] = is_1g;
    fec_next[llid]  = is_1g && fec;
    rate_1g <= rate_next;
    fec_1g  <= fec_next;
  endtask

  function automatic int poll_threshold(input cfg_t c);
    longint poll_units;
    longint timeout_units;
    poll_units = longint'(c.dba_poll) >> 11;
    timeout_units = (longint'(c.onu_timeout) < TIMEOUT_CLAMP ? longint'(c.onu_timeout) : TIMEOUT_CLAMP) >> 13;
    return int'(poll_units < timeout_units ? poll_units : timeout_units);
  endfunction

  // The whole vector is written each time because Verilator keeps only the
  // last of several nonblocking writes to elements of it in one time step
  task automatic set_registered(input llid_t llid, input bit value);
    reg_next[llid] = value;
    registered <= reg_next;
  endtask

  // Horizon that leaves the next pass a capacity of k TQ
  task automatic set_capacity(input int k);
    horizon <= tq_t'(int'(h0_of(cfg)) + int'(cfg.dba_cycle) - k);
  endtask

  task automatic wait_boundary();
    int seen;
    longint started;
    seen = boundaries;
    started = cycle;
    while (boundaries == seen) begin
      @(posedge clk);
      if (cycle - started > WATCHDOG_CYCLES) $fatal(1, "tb_dba: watchdog, no boundary after %0d cycles", cycle - started);
    end
  endtask

  task automatic wait_pass_end();
    longint started;
    started = cycle;
    while (!(pass_open && pass_ended)) begin
      @(posedge clk);
      if (cycle - started > WATCHDOG_CYCLES) $fatal(1, "tb_dba: watchdog, pass running for %0d cycles", cycle - started);
    end
  endtask

  // Directed inputs are written and every REPORT taken before the boundary
  task automatic settle();
    int seen;
    seen = boundaries;
    @(posedge clk);
    while (cfg_queue.size() != 0 || rpt_queue.size() != 0 || rpt_valid || cfg_wr_valid) @(posedge clk);
    repeat (RPT_QUIET + 2) @(posedge clk);
    if (boundaries != seen) fail("directed inputs of a step crossed a boundary");
  endtask

  task automatic next_pass();
    settle();
    wait_boundary();
    wait_pass_end();
  endtask

  // Moves localTime to offset 1000 TQ of stamp unit u, at or past the next
  // target, so that the boundary comes in the cycle it lands
  task automatic jump_to_unit(input logic [15:0] u);
    logic [15:0] ahead;
    tq_t target;
    settle();
    ahead  = u - now.tq[26:11];
    target = {now.tq[31:11], 11'd0} + (tq_t'(ahead) << 11) + tq_t'(1000);
    if (tq_diff(target, next_target) < 0 || tq_diff(target, now.tq) < 16) begin
      fail($sformatf("unit %0d cannot be reached by a jump past the next boundary time %0d", u, next_target));
      return;
    end
    jump_to <= target;
    jump_pending <= 1'b1;
    @(posedge clk);
    jump_pending <= 1'b0;
    wait_boundary();
    wait_pass_end();
  endtask

  task automatic expect_grant(input llid_t llid, input int least, input int most, input string what);
    directed_checks++;
    if (pass_count[llid] != 1 || pass_len[llid] < least || pass_len[llid] > most)
      fail($sformatf("%s: LLID %0d got %0d requests, %0d TQ, expected one of %0d to %0d TQ", what, llid,
                     pass_count[llid], pass_len[llid], least, most));
  endtask

  task automatic expect_none(input llid_t llid, input string what);
    directed_checks++;
    if (pass_count[llid] != 0)
      fail($sformatf("%s: LLID %0d got %0d requests, %0d TQ, expected none", what, llid, pass_count[llid],
                     pass_len[llid]));
  endtask

  task automatic expect_overload(input bit want, input string what);
    directed_checks++;
    if (end_overload !== want || pulses != int'(want))
      fail($sformatf("%s: DBA_STATUS.OVERLOAD %0b and %0d overload pulses, expected %0b", what, end_overload, pulses,
                     want));
  endtask

  // Reset, then no LLID registered and the latched values fixed
  task automatic directed_start(input int cycle_tq);
    cfg_fixed = 1'b1;
    edge_pct = 0;
    exact_pct = 0;
    cfg.dba_cycle = 17'(cycle_tq);
    horizon <= '0;
    apply_reset(3, 1'b0);
    init_writes.delete();
    reg_next = '0;
    registered <= reg_next;
    wait_boundary();
    wait_pass_end();
  endtask

  initial begin
    int seed;
    bit tests_known;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (64'(seed) << 17) ^ 64'(seed);
    void'(rnd());
    cycle = 0;
    errors = 0;
    stim_on = 1'b0;
    time_start = '0;
    next_free = '0;
    horizon = '0;
    rst_n = 1'b0;
    req_ready = 1'b0;
    rpt_valid = 1'b0;
    cfg_wr_valid = 1'b0;
    cfg_wr = '0;
    rpt = '0;
    force_rpt = 1'b0;
    force_live = 1'b0;
    force_llid = '0;
    registered = '0;
    reg_prev = '0;
    rate_1g = '0;
    fec_1g = '0;
    rate_next = '0;
    fec_next = '0;
    vary_1g = 1'b0;
    rate_pm = 0;
    served_1g_seen = 0;
    splits_1g_seen = 0;
    held_1g_seen = 0;
    rate_changes = 0;
    rpt_offered = 0;
    config_defaults();
    clear_bench();
    for (int i = 0; i < LLID_N; i++) rtt[i] = int'(rnd_range(8, RTT_MAX));
    for (int i = 0; i < ROUNDS_N; i++) rounds_seen[i] = 0;
    jump_pending = 1'b0;
    jump_to = '0;
    cfg_fixed = 1'b0;

    // Common settings, then each test's own
    cycle_lo = CYCLE_MIN;
    cycle_hi = 40_000;
    rpt_pm = 20;
    rpt_read_pm = 0;
    cfg_pm = 2;
    reg_pm = 1;
    dereg_held_pm = 0;
    edge_pct = 25;
    ready_pct = 75;
    horizon_moving = 1'b0;
    horizon_bump = 0;
    cfg_in_pass_only = 1'b0;
    big_rates = 1'b0;
    active_only = 1'b0;
    overload_pct = 25;
    poll_short_pct = 40;
    big_report_pct = 0;
    split_edges = 0;
    exact_pct = 30;
    exact_next = 1'b0;
    exact_set = 1'b0;
    for (int i = 0; i < EDGE_N; i++) exact_seen[i] = 0;
    tests_known = 1'b1;

    case (test_name)
      "random": begin
        choose_active(int'(rnd_range(8, LLID_N)));
        horizon_moving = seed % 2 == 1;
        horizon_bump = 1;
        rpt_read_pm = 20;
        exact_pct = 40;
        time_start = (seed == 3) ? 32'hFFFF_0000 : tq_t'(rnd());
        apply_reset(6, 1'b0);
        stim_on = 1'b1;
        cfg <= random_config(cfg);
        run_passes(24);
        // A long cycle at the end
        cycle_lo = 100_000;
        cycle_hi = CYCLE_MAX;
        run_passes(3);
        // A seed that drew few exact capacities gets more, in short cycles
        cycle_lo = CYCLE_MIN;
        cycle_hi = 40_000;
        exact_pct = 100;
        for (int extra = 0; extra < 16 && exact_met() <= 2; extra++) run_passes(1);
        finish_run();
        require(passes_overload > 0 && passes_overload < passes_checked, "passes with and without overload");
        require(polled_seen > 0 && rounds_seen[1] + rounds_seen[2] + rounds_seen[3] + rounds_seen[4] > 0,
                "polls and excess rounds");
        require(exact_met() > 2, "capacities that the pass meets exactly");
        require(rpt_dropped > 0 && reg_toggles > 0, "dropped REPORTs and registration changes");
        require(reused_seen > 0, "grants on a REPORT that an earlier pass granted on");
      end
      "midpass": begin
        choose_active(24);
        rpt_pm = 30;
        rpt_read_pm = 150;
        cfg_pm = 60;
        reg_pm = 8;
        dereg_held_pm = 100;
        edge_pct = 100;
        ready_pct = 30;
        cfg_in_pass_only = 1'b1;
        apply_reset(4, 1'b0);
        stim_on = 1'b1;
        cfg <= random_config(cfg);
        cycle_hi = 20_000;
        run_passes(40);
        finish_run();
        require(cfg_writes_in_pass > 50 && edge_writes > 20, "LLID_CFG writes during passes and around boundaries");
        require(reg_toggles_in_pass > 5 && held_deregs > 0 && edge_regs > 20,
                "registration changes during passes, around boundaries and of held requests");
        require(bm_dpi_dba_stat(STAT_RPT_WAITS) > 10 && bm_dpi_dba_stat(STAT_RPT_LATE) > 10,
                "REPORTs meeting the scan's read and written after it");
        require(bm_dpi_dba_stat(STAT_RPT_CLEARED) > 0, "REPORTs cleared at a boundary that found their LLID not REGISTERED");
      end
      "reset": begin
        choose_active(int'(rnd_range(16, 64)));
        ready_pct = 50;
        rpt_read_pm = 20;
        apply_reset(3, 1'b0);
        stim_on = 1'b1;
        cfg <= random_config(cfg);
        cycle_hi = 20_000;
        run_passes(2);
        for (int r = 0; r < 8; r++) begin
          case (r % 4)
            0, 1: wait_in_pass(200);
            2: begin
              // In the sweep of the previous reset
              apply_reset(int'(rnd_range(1, 5)), 1'b0);
              repeat (rnd_range(1, 250)) @(posedge clk);
            end
            default: begin
              while (!(pass_open && pass_ended)) @(posedge clk);
              repeat (rnd_range(1, 200)) @(posedge clk);
            end
          endcase
          apply_reset(int'(rnd_range(1, 20)), 1'b1);
          resets_done++;
          run_passes(int'(rnd_range(1, 3)));
        end
        finish_run();
        require(resets_in_pass >= 3, "resets in the middle of a pass");
      end
      "wrap": begin
        choose_active(int'(rnd_range(16, 64)));
        poll_short_pct = 90;
        horizon_moving = 1'b1;
        horizon_bump = 1;
        time_start = 32'hFFFF_FF00;
        apply_reset(3, 1'b0);
        stim_on = 1'b1;
        cycle_hi = 18_000;
        run_passes(8);
        // localTime[26:11] wraps at every 2^27 TQ as well
        time_start = 32'h07FF_FF00;
        apply_reset(3, 1'b0);
        run_passes(8);
        finish_run();
        require(polled_seen > 0 && wraps_in_pass >= 2, "passes and polls across the wrap");
      end
      "split": begin
        // Few LLIDs with large rates and REPORTs, so that one grant can take
        // most of a long cycle
        choose_active(3);
        active_only = 1'b1;
        poll_short_pct = 0;
        big_rates = 1'b1;
        big_report_pct = 80;
        overload_pct = 80;
        rpt_pm = 5;
        cycle_lo = 110_000;
        cycle_hi = CYCLE_MAX;
        apply_reset(3, 1'b0);
        stim_on = 1'b1;
        cfg <= random_config(cfg);
        run_passes(16);
        finish_run();
        require(splits_seen > 0 && split_pairs > 0 && capped_seen > 0,
                "grants above 65,535 TQ sent as two requests and a first grant capped");
      end
      "overload": begin
        choose_active(LLID_N);
        rpt_pm = 50;
        exact_pct = 40;
        overload_pct = 40;
        cycle_hi = 22_000;
        apply_reset(3, 1'b0);
        reg_next = '1;
        registered <= reg_next;
        stim_on = 1'b1;
        cfg <= random_config(cfg);
        run_passes(20);
        finish_run();
        require(passes_overload >= 10, "overloaded passes");
        require(left_out_total > 100, "LLIDs left out");
      end
      "latest": begin
        // Sixteen LLIDs report once and are granted on that REPORT in every
        // pass, each at least T(gb) and at most T(q)
        int guaranteed[LLID_N];
        int wanted[LLID_N];
        int gb;
        int served[LLID_N];
        int total;
        llid_t x;
        choose_active(16);
        directed_start(CYCLE_MIN);
        for (int i = 0; i < active_n; i++) begin
          guaranteed[i] = int'(rnd_range(1, 40));
          wanted[i] = int'(rnd_range(128, 8 * 128 * guaranteed[i]));
          set_registered(active[i], 1'b1);
          cfg_queue.push_back('{active[i], rates(4 * guaranteed[i], guaranteed[i])});
          rpt_queue.push_back('{active[i], 32'(wanted[i])});
          wanted[i] = wanted[i] < 512 * guaranteed[i] ? wanted[i] : 512 * guaranteed[i];
        end
        next_pass();
        for (int k = 0; k < 6; k++) begin
          next_pass();
          for (int i = 0; i < active_n; i++) begin
            gb = wanted[i] < 128 * guaranteed[i] ? wanted[i] : 128 * guaranteed[i];
            expect_grant(active[i], grant_tq(gb), grant_tq(wanted[i]), "REPORT granted again");
          end
          expect_overload(1'b0, "every guaranteed part fits");
        end

        // Not REGISTERED at a boundary: no grant and the REPORT is gone, so
        // the LLID registered again is polled
        x = active[0];
        set_registered(x, 1'b0);
        next_pass();
        expect_none(x, "LLID not REGISTERED at the boundary");
        set_registered(x, 1'b1);
        next_pass();
        expect_grant(x, grant_tq(0), grant_tq(0), "LLID registered again with no new REPORT");
        rpt_queue.push_back('{x, 32'(wanted[0])});
        next_pass();
        gb = wanted[0] < 128 * guaranteed[0] ? wanted[0] : 128 * guaranteed[0];
        expect_grant(x, grant_tq(gb), grant_tq(wanted[0]), "new REPORT after registering again");

        // Half the guaranteed parts fit: the rotation serves every LLID on
        // its one REPORT within a few passes
        total = 0;
        for (int i = 0; i < active_n; i++) begin
          total += grant_tq(wanted[i] < 128 * guaranteed[i] ? wanted[i] : 128 * guaranteed[i]) + overhead_tq();
          served[i] = 0;
        end
        set_capacity(total / 2);
        for (int k = 0; k < 12; k++) begin
          next_pass();
          for (int i = 0; i < active_n; i++) served[i] += int'(pass_len[active[i]] > grant_tq(0));
        end
        for (int i = 0; i < active_n; i++) begin
          directed_checks++;
          if (served[i] == 0) fail($sformatf("LLID %0d got no grant on its REPORT in 12 overloaded passes", active[i]));
        end
        horizon <= '0;
        next_pass();
        finish_run();
        require(directed_checks > 100 && reused_seen > 80, "grants on REPORTs that earlier passes granted on");
        require(passes_overload >= 4, "overloaded passes with REPORTs used again");
        require(bm_dpi_dba_stat(STAT_RPT_CLEARED) > 0, "a REPORT cleared at a boundary");
      end
      "poll_clamp": begin
        // Polls at thresholds near the 16-bit stamp range. localTime jumps
        // to one unit short of the threshold, then to exactly it.
        int thresholds[5];
        cfg_t variant;
        logic [15:0] stamp;
        choose_active(4);
        directed_start(CYCLE_MIN);
        for (int i = 0; i < active_n; i++) begin
          set_registered(active[i], 1'b1);
          cfg_queue.push_back('{active[i], rates(10, 0)});
        end
        next_pass();
        for (int i = 0; i < active_n; i++) expect_grant(active[i], grant_tq(0), grant_tq(0), "first poll");
        stamp = pass_start_tq[26:11];
        for (int v = 0; v < 5; v++) begin
          variant = cfg;
          case (v)
            0: {variant.dba_poll, variant.onu_timeout} = {32'hFFFF_FFFF, 32'hFFFF_FFFF};
            1: {variant.dba_poll, variant.onu_timeout} = {32'd1 << 27, 32'hFFFF_FFFF};
            2: {variant.dba_poll, variant.onu_timeout} = {32'hFFFF_FFFF, 32'(TIMEOUT_CLAMP - 1)};
            3: {variant.dba_poll, variant.onu_timeout} = {(32'd1 << 27) - 32'd1, 32'd1 << 27};
            default: {variant.dba_poll, variant.onu_timeout} = {32'd16000 * 2048 + 2047, 32'hFFFF_FFFF};
          endcase
          cfg <= variant;
          thresholds[v] = poll_threshold(variant);
          jump_to_unit(stamp + 16'(thresholds[v] - 1));
          for (int i = 0; i < active_n; i++)
            expect_none(active[i], $sformatf("age %0d of %0d", thresholds[v] - 1, thresholds[v]));
          next_pass();
          for (int i = 0; i < active_n; i++)
            expect_grant(active[i], grant_tq(0), grant_tq(0), "poll past the threshold");
          stamp = pass_start_tq[26:11];
          jump_to_unit(stamp + 16'(thresholds[v]));
          for (int i = 0; i < active_n; i++)
            expect_grant(active[i], grant_tq(0), grant_tq(0),
                         $sformatf("age %0d of %0d", thresholds[v], thresholds[v]));
          stamp = pass_start_tq[26:11];
          next_pass();
          for (int i = 0; i < active_n; i++) expect_none(active[i], "poll just made");
        end
        next_pass();
        finish_run();
        require(thresholds[0] == 16382 && thresholds[2] == 16381 && thresholds[4] == 16000,
                "thresholds from the clamp and from DBA_POLL");
        require(aged_seen >= 40 && directed_checks >= 80, "polls due by age at the threshold");
      end
      "trim": begin
        // One LLID whose guaranteed part exceeds the capacity is served with
        // the capacity and the pass is an overload
        int fgb;
        llid_t x;
        choose_active(2);
        directed_start(CYCLE_MIN);
        x = active[0];
        set_registered(x, 1'b1);
        cfg_queue.push_back('{x, rates(200, 100)});
        rpt_queue.push_back('{x, 32'd20_000});
        next_pass();
        fgb = grant_tq(12_800) + overhead_tq();
        set_capacity(fgb - 1);
        next_pass();
        expect_grant(x, fgb - 1 - overhead_tq(), fgb - 1 - overhead_tq(), "first LLID capped");
        expect_overload(1'b1, "first LLID capped");
        set_capacity(fgb);
        next_pass();
        expect_grant(x, fgb - overhead_tq(), fgb - overhead_tq(), "guaranteed part fits exactly");
        expect_overload(1'b0, "guaranteed part fits exactly");
        set_capacity(fgb + 1);
        next_pass();
        expect_grant(x, fgb + 1 - overhead_tq(), fgb + 1 - overhead_tq(), "1 TQ of excess");
        expect_overload(1'b0, "1 TQ of excess");
        set_capacity(grant_tq(0) + overhead_tq() - 1);
        next_pass();
        expect_none(x, "capacity below F(0)");
        expect_overload(1'b1, "capacity below F(0)");
        // Its credit brings the guaranteed part to the whole REPORT
        set_capacity(int'(cfg.dba_cycle));
        next_pass();
        expect_grant(x, grant_tq(20_000), grant_tq(20_000), "credit after being left out");
        expect_overload(1'b0, "credit after being left out");

        // Capped, with a second LLID left out
        set_registered(active[1], 1'b1);
        cfg_queue.push_back('{active[1], rates(200, 100)});
        rpt_queue.push_back('{active[1], 32'd20_000});
        next_pass();
        for (int k = 0; k < 4; k++) begin
          set_capacity(fgb - 1 - k);
          next_pass();
          expect_overload(1'b1, "first LLID capped, the other left out");
        end
        horizon <= '0;
        next_pass();
        finish_run();
        require(trimmed_alone >= 1 && capped_seen >= 5, "passes whose first LLID was capped");
      end
      "1g_mixed": begin
        // Random passes with 1G and 10G LLIDs, then directed 1G sizes. Every
        // pass is compared with the model when it closes.
        llid_t a_1g;
        llid_t b_fec;
        llid_t c_10g;
        llid_t d_big;
        int len;
        int both;
        int served_10g;
        int served_big;
        choose_active(int'(rnd_range(24, 96)));
        for (int i = 0; i < active_n; i++) begin
          rate_next[active[i]] = rnd() % 2 == 0;
          fec_next[active[i]]  = rate_next[active[i]] && rnd() % 2 == 0;
        end
        rate_1g <= rate_next;
        fec_1g <= fec_next;
        vary_1g = 1'b1;
        rate_pm = 20;
        horizon_moving = seed % 2 == 1;
        horizon_bump = 1;
        rpt_read_pm = 20;
        big_report_pct = 10;
        exact_pct = 40;
        time_start = tq_t'(rnd());
        apply_reset(4, 1'b0);
        stim_on = 1'b1;
        cfg <= random_config(cfg);
        run_passes(20);
        cycle_lo = 100_000;
        cycle_hi = CYCLE_MAX;
        run_passes(3);
        finish_run();

        // Few 1G LLIDs at the largest rates in long cycles, for split and
        // held footprints
        choose_active(3);
        for (int i = 0; i < active_n; i++) begin
          rate_next[active[i]] = 1'b1;
          fec_next[active[i]]  = i == 1;
        end
        rate_1g <= rate_next;
        fec_1g <= fec_next;
        rate_pm = 0;
        active_only = 1'b1;
        poll_short_pct = 0;
        big_rates = 1'b1;
        big_report_pct = 80;
        overload_pct = 80;
        rpt_pm = 5;
        horizon_moving = 1'b0;
        apply_reset(3, 1'b0);
        stim_on = 1'b1;
        cfg <= random_config(cfg);
        run_passes(12);
        finish_run();
        stim_on = 1'b0;
        big_rates = 1'b0;
        active_only = 1'b0;

        // DIRECTED SIZES
        // The 1G laser-off time differs from the 10G one, so a footprint
        // charged with the wrong OG shows.
        choose_active(4);
        a_1g  = active[0];
        b_fec = active[1];
        c_10g = active[2];
        d_big = active[3];
        rate_next = '0;
        fec_next = '0;
        set_rate(a_1g, 1'b1, 1'b0);
        set_rate(b_fec, 1'b1, 1'b1);
        set_rate(d_big, 1'b1, 1'b0);
        cfg.laser_on      = 16'd32;
        cfg.laser_off     = 16'd32;
        cfg.sync_time     = 16'd50;
        cfg.guard         = 16'd4;
        cfg.gate_lead     = 16'd625;
        cfg.rx_reset_lead = 16'd16;
        cfg.laser_on_1g   = 16'd32;
        cfg.sync_time_1g  = 16'd54;
        cfg.laser_off_1g  = 16'd20;
        cfg.dba_poll      = 32'd0;  // a poll in every pass
        cfg.onu_timeout   = 32'd3_125_000;
        directed_start(CYCLE_MAX);
        set_registered(a_1g, 1'b1);
        set_registered(b_fec, 1'b1);
        set_registered(c_10g, 1'b1);
        cfg_queue.push_back('{a_1g, rates(100, 100)});
        cfg_queue.push_back('{b_fec, rates(100, 100)});
        cfg_queue.push_back('{c_10g, rates(100, 100)});
        rpt_queue.push_back('{a_1g, 32'd1000});
        rpt_queue.push_back('{b_fec, 32'd1001});
        rpt_queue.push_back('{c_10g, 32'd1000});
        next_pass();
        expect_grant(a_1g, grant_tq_1g(1000, 1'b0), grant_tq_1g(1000, 1'b0), "1G grant without FEC");
        expect_grant(b_fec, grant_tq_1g(1001, 1'b1), grant_tq_1g(1001, 1'b1), "1G grant with FEC, odd bytes");
        expect_grant(c_10g, grant_tq(1000), grant_tq(1000), "10G grant beside 1G ones");
        rpt_queue.push_back('{a_1g, 32'd1});
        rpt_queue.push_back('{b_fec, 32'd0});
        rpt_queue.push_back('{c_10g, 32'd0});
        next_pass();
        expect_grant(a_1g, grant_tq_1g(1, 1'b0), grant_tq_1g(1, 1'b0), "1G grant of one byte");
        expect_grant(b_fec, grant_tq_1g(0, 1'b1), grant_tq_1g(0, 1'b1), "1G poll with FEC");
        expect_grant(c_10g, grant_tq(0), grant_tq(0), "10G poll");
        rpt_queue.push_back('{a_1g, 32'd0});
        next_pass();
        expect_grant(a_1g, grant_tq_1g(0, 1'b0), grant_tq_1g(0, 1'b0), "1G poll without FEC");

        // Guaranteed part of a 1G LLID at capacity F1(gb) - 1, F1(gb), F1(gb)
        // + 1, and below F1(0), alone
        set_registered(b_fec, 1'b0);
        set_registered(c_10g, 1'b0);
        cfg_queue.push_back('{a_1g, rates(200, 100)});
        rpt_queue.push_back('{a_1g, 32'd20_000});
        next_pass();
        len = grant_tq_1g(12_800, 1'b0) + overhead_tq_1g();
        set_capacity(len - 1);
        next_pass();
        expect_grant(a_1g, len - 1 - overhead_tq_1g(), len - 1 - overhead_tq_1g(), "1G LLID capped");
        expect_overload(1'b1, "1G LLID capped");
        set_capacity(len);
        next_pass();
        expect_grant(a_1g, len - overhead_tq_1g(), len - overhead_tq_1g(), "1G guaranteed part fits exactly");
        expect_overload(1'b0, "1G guaranteed part fits exactly");
        set_capacity(len + 1);
        next_pass();
        expect_grant(a_1g, len + 1 - overhead_tq_1g(), len + 1 - overhead_tq_1g(), "1G, 1 TQ of excess");
        set_capacity(grant_tq_1g(0, 1'b0) + overhead_tq_1g() - 1);
        next_pass();
        expect_none(a_1g, "capacity below F1(0)");
        expect_overload(1'b1, "capacity below F1(0)");
        horizon <= '0;
        next_pass();

        // Largest 1G overheads: polls and the largest maximum rate, alone
        // and then beside a 10G poll
        set_registered(a_1g, 1'b0);
        cfg.laser_on_1g  = 16'd16383;
        cfg.sync_time_1g = 16'd16383;
        set_registered(b_fec, 1'b1);
        set_registered(c_10g, 1'b1);
        next_pass();
        expect_grant(b_fec, grant_tq_1g(0, 1'b1), grant_tq_1g(0, 1'b1), "1G poll at the largest overheads");
        expect_grant(c_10g, grant_tq(0), grant_tq(0), "10G poll beside it");
        set_registered(b_fec, 1'b0);
        set_registered(c_10g, 1'b0);
        set_registered(d_big, 1'b1);
        cfg_queue.push_back('{d_big, rates(32767, 32767)});
        rpt_queue.push_back('{d_big, 32'hFFFF_FFFF});
        next_pass();
        for (int k = 0; k < 2; k++) begin
          next_pass();
          // Capped at K and split, each half charged OG1
          len  = int'(cfg.dba_cycle) - overhead_tq_1g();
          both = len - overhead_tq_1g();
          directed_checks++;
          if (pass_count[d_big] != 2 || pass_len[d_big] != both)
            fail($sformatf("1G LLID at the largest rate got %0d requests of %0d TQ, expected two of %0d TQ",
                           pass_count[d_big], pass_len[d_big], both));
          expect_overload(1'b1, "1G LLID at the largest rate alone");
        end
        // Beside a 10G poll only one of the two fits in a pass, whichever
        // comes first, so a footprint wrapped at 19 bits would show as both
        set_registered(c_10g, 1'b1);
        served_10g = 0;
        served_big = 0;
        for (int k = 0; k < 4; k++) begin
          next_pass();
          directed_checks++;
          if (pass_count[c_10g] != 0 && pass_count[d_big] != 0)
            fail("10G poll and 1G LLID at the largest rate both served in one pass");
          served_10g += int'(pass_count[c_10g] != 0);
          served_big += int'(pass_count[d_big] != 0);
          expect_overload(1'b1, "1G LLID at the largest rate beside a 10G poll");
        end
        directed_checks++;
        if (served_10g == 0 || served_big == 0)
          fail($sformatf("in turn: 10G poll served %0d times, 1G LLID %0d times in 4 passes", served_10g, served_big));
        set_registered(d_big, 1'b0);
        set_registered(c_10g, 1'b0);
        next_pass();
        finish_run();
        require(served_1g_seen > 100 && rate_changes > 10, "1G LLIDs served and rates changed");
        require(splits_1g_seen > 0 && held_1g_seen > 4, "split 1G grants and 1G footprints past 19 bits");
        require(directed_checks >= 29, "directed 1G sizes");
        $display("RESULT: 1G LLIDs served %0d, 1G splits %0d, 1G footprints past 2^19 - 1 %0d, rate changes %0d",
                 served_1g_seen, splits_1g_seen, held_1g_seen, rate_changes);
      end
      default: tests_known = 1'b0;
    endcase
    if (!tests_known) fail($sformatf("unknown test %s", test_name));

    if (bm_dpi_dba_stat(STAT_MISMATCHES) != 0)
      fail($sformatf("%0d model mismatches", bm_dpi_dba_stat(STAT_MISMATCHES)));
    if (passes_checked == 0) fail("no pass was checked");

    $display("RESULT: %0d passes checked (%0d with the end timed), %0d requests, %0d overloaded, %0d empty",
             passes_checked, passes_timed, requests_checked, passes_overload, passes_empty);
    $display("RESULT: polled %0d (%0d by age), split %0d (%0d pairs seen), capped %0d (%0d the only overload), left out %0d, excess rounds 0..4: %0d %0d %0d %0d %0d",
             polled_seen, aged_seen, splits_seen, split_pairs, capped_seen, trimmed_alone, left_out_total,
             rounds_seen[0], rounds_seen[1], rounds_seen[2], rounds_seen[3], rounds_seen[4]);
    $display("RESULT: %0d grants on a REPORT already granted on, %0d REPORTs cleared at a boundary, %0d directed checks",
             reused_seen, bm_dpi_dba_stat(STAT_RPT_CLEARED), directed_checks);
    $display("RESULT: REPORTs %0d (%0d dropped, %0d aimed at the scan, %0d meeting its read, %0d written after it)",
             rpt_taken, rpt_dropped, rpt_aimed, bm_dpi_dba_stat(STAT_RPT_WAITS), bm_dpi_dba_stat(STAT_RPT_LATE));
    $display("RESULT: LLID_CFG writes %0d (%0d in a pass, %0d around a boundary), registration changes %0d (%0d in a pass, %0d around a boundary, %0d of held requests)",
             cfg_writes, cfg_writes_in_pass, edge_writes, reg_toggles, reg_toggles_in_pass, edge_regs, held_deregs);
    $display("RESULT: resets %0d (%0d in a pass), %0d requests withdrawn after deregistration", resets_done,
             resets_in_pass, withdrawn_seen);
    $display("RESULT: capacity set to F(0), the first F(gb), a sum of F(gb) and the sum of F(q), each give or take 1 TQ: %0d %0d %0d %0d",
             exact_seen[EDGE_POLL], exact_seen[EDGE_FIRST], exact_seen[EDGE_GUARANTEED], exact_seen[EDGE_WANTED]);
    $display("RESULT: longest pass %0d cycles to its last request offered, not counting waits for ready (bound %0d), longest REPORT wait %0d cycles",
             length_max, PASS_BOUND, rpt_wait_max);
    $display("tb_dba: %0d errors", errors);
    if (errors == 0) $display("tb_dba: PASS");
    else $error("tb_dba: FAIL");
    $finish;
  end

endmodule
