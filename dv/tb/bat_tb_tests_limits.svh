// REGISTER LIMIT TESTS

localparam int unsigned TIMEOUT_LIMIT = 32'h07FF_C000;  // 2^27 - 2^14
localparam int SEEN_UNIT_TQ = 4096;

typedef struct {
  logic [31:0] stored;
  logic [31:0] data;
  logic [3:0]  strobes;
  logic [31:0] expected;
} clamp_case_t;

typedef struct {
  int unsigned poll;
  int unsigned timeout;
} poll_phase_t;

// ONU_TIMEOUT as discovery and the allocator apply it
function automatic int unsigned timeout_applied(int unsigned value);
  return value < TIMEOUT_LIMIT ? value : TIMEOUT_LIMIT;
endfunction

task automatic read_llid_state(int llid, output int state);
  logic [31:0] value;
  apb.read(A_LLID_STATE + 16'(4 * llid), value);
  state = value[1:0];
endtask

// Reads LLID_STATE until it leaves the given state. The change lies after
// localTime last_tq and no later than seen_tq.
task automatic wait_state_change(int llid, int from, int limit_cycles, output int state, output int unsigned last_tq,
                                 output int unsigned seen_tq, output bit changed);
  longint start = cycle;
  changed = 1'b0;
  last_tq = local_tq();
  while (cycle - start < limit_cycles) begin
    int unsigned at = local_tq();
    read_llid_state(llid, state);
    if (state != from) begin
      seen_tq = at;
      changed = 1'b1;
      return;
    end
    last_tq = at;
    wait_cycles(16);
  end
endtask

// Stops the host grants and lets every window close, so that localTime can be
// moved with nothing placed. The wait covers the REPORT of the last burst.
task automatic quiet_schedule();
  poll_on = 1'b0;
  wait (!poll_busy);
  wait_sched_idle(20_000);
  wait_cycles(500);
endtask

// Moves localTime to offset TQ into the last-seen unit before the given one,
// rounded down to a multiple of 4 TQ as the preset needs
task automatic move_to_unit(int unsigned unit_start, int unsigned offset);
  preset_local_time((unit_start - SEEN_UNIT_TQ + offset) & ~32'd3);
endtask

// MPCP TIMEOUT AND QUARANTINE AT THE LARGEST ONU_TIMEOUT

// Each value of ONU_TIMEOUT takes one silent LLID through its MPCP timeout and
// its quarantine, while the other ONUs are polled by the host. localTime is
// moved over the 2.1 s of each wait, so each LLID is read about one unit
// either side of its deadline.
task automatic test_timeout_limits();
  int unsigned values[5] = '{32'h07FF_BFFF, 32'h07FF_C000, 32'h07FF_C001, 32'h8000_0000, 32'hFFFF_FFFF};
  int llids[6];
  int state;
  bit done, changed;
  logic [31:0] seen;
  int unsigned timeout, units, deadline_start, latest_tq, last_tq, seen_tq, release_low, release_high;
  counters_t first_counts, last_counts, delta;
  set_limit(3_000_000);
  cfg_disc_period = 20_000;
  start_up(400_000);
  poll_interval = 500;
  poll_max_tq = 500;
  poll_on = 1'b1;
  bring_up(6, 1, 1000, 15_000, 1000, 1_500_000, done);
  apb.write(A_CTRL, 32'h0);
  for (int k = 0; k < 6; k++) llids[k] = bm_dpi_onu_link_llid(k, 0);
  wait_cycles(20_000);
  read_counters(first_counts);

  foreach (values[i]) begin
    int llid = llids[i];
    timeout = timeout_applied(values[i]);
    units = timeout / SEEN_UNIT_TQ;
    apb.write(A_ONU_TIMEOUT, values[i]);

    // Silent for four units, while the others are polled
    poll_llid[llid] = 1'b0;
    wait_cycles(6 * SEEN_UNIT_TQ * 5 / 4);
    quiet_schedule();
    read_llid_state(llid, state);
    check(state == LLID_REGISTERED, $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d left REGISTERED (state %0d) after six units",
                                              values[i], llid, state));
    apb.read(A_LAST_SEEN + 16'(4 * llid), seen);

    // Deregistered once now - LAST_SEEN exceeds units + 1, and no later than
    // ONU_TIMEOUT + 13,200 TQ after the last MPCPDU
    deadline_start = ((local_tq() >> 12) + 32'(16'(seen[15:0] + 16'(units + 2) - 16'(local_tq() >> 12)))) << 12;
    latest_tq = deadline_start - (units + 2) * SEEN_UNIT_TQ + (SEEN_UNIT_TQ - 1) + timeout + 13_200;
    move_to_unit(deadline_start, 2048);
    read_llid_state(llid, state);
    check(state == LLID_REGISTERED, $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d in state %0d half a unit before its deadline",
                                              values[i], llid, state));
    wait_state_change(llid, LLID_REGISTERED, 4 * SEEN_UNIT_TQ * 5 / 4, state, last_tq, seen_tq, changed);
    poll_on = 1'b1;
    check(changed && state == LLID_QUARANTINE,
          $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d in state %0d two units after its deadline", values[i], llid, state));
    check($signed(seen_tq - deadline_start) >= 0,
          $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d timed out at %0d TQ, before unit 0x%04h (LAST_SEEN 0x%04h + %0d)",
                    values[i], llid, seen_tq, 16'(deadline_start >> 12), seen[15:0], units + 2));
    check($signed(last_tq - latest_tq) < 0,
          $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d still registered at %0d TQ, past %0d TQ", values[i], llid, last_tq,
                    latest_tq));
    $display("RESULT: timeout_limits onu_timeout=0x%08h llid=%0d last_seen=0x%04h dereg_after_unit_start_tq=%0d",
             values[i], llid, seen[15:0], seen_tq - deadline_start);

    // Quarantine until unit ((t + O + 6400) >> 12) + 1, t the deregistration
    // time. The schedule horizon is far below O.
    release_low = ((last_tq + 1 + timeout + 6400) & ~32'hFFF) + SEEN_UNIT_TQ;
    release_high = ((seen_tq + timeout + 6400) & ~32'hFFF) + SEEN_UNIT_TQ;
    wait_cycles(6 * SEEN_UNIT_TQ * 5 / 4);
    quiet_schedule();
    read_llid_state(llid, state);
    check(state == LLID_QUARANTINE, $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d left quarantine (state %0d) after six units",
                                              values[i], llid, state));
    move_to_unit(release_low, 2048);
    read_llid_state(llid, state);
    check(state == LLID_QUARANTINE, $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d in state %0d half a unit before its release",
                                              values[i], llid, state));
    wait_state_change(llid, LLID_QUARANTINE, 4 * SEEN_UNIT_TQ * 5 / 4, state, last_tq, seen_tq, changed);
    poll_on = 1'b1;
    check(changed && state == LLID_FREE, $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d in state %0d after its release time",
                                                   values[i], llid, state));
    check($signed(seen_tq - release_low) >= 0,
          $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d released at %0d TQ, before unit 0x%04h", values[i], llid, seen_tq,
                    16'(release_low >> 12)));
    check($signed(last_tq - (release_high + 256)) < 0,
          $sformatf("ONU_TIMEOUT 0x%08h: LLID %0d still in quarantine at %0d TQ, unit 0x%04h began at %0d TQ", values[i],
                    llid, last_tq, 16'(release_high >> 12), release_high));
    $display("RESULT: timeout_limits onu_timeout=0x%08h llid=%0d release_after_unit_start_tq=%0d", values[i], llid,
             seen_tq - release_low);

    // The polled LLIDs kept their registration
    for (int k = i + 1; k < 6; k++) begin
      read_llid_state(llids[k], state);
      check(state == LLID_REGISTERED, $sformatf("ONU_TIMEOUT 0x%08h: polled LLID %0d in state %0d", values[i], llids[k],
                                                state));
    end
    wait_cycles(2 * SEEN_UNIT_TQ * 5 / 4);
  end

  quiet_schedule();
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_DEREG] == 5, $sformatf("DEREG %0d, expected one for each ONU_TIMEOUT value", delta[EV_DEREG]));
  for (int k = 0; k < 5; k++)
    check(bm_dpi_onu_link_state(k, 0) == 0, $sformatf("ONU %0d kept its LLID after the deregister REGISTER", k));
  check(bm_dpi_onu_link_state(5, 0) == 2, "the ONU polled throughout lost its LLID");
  check_clean(delta);
endtask

// POLL INTERVAL AT THE LARGEST DBA_POLL AND ONU_TIMEOUT

// Interval between the GATE timestamps of two polls, which a move of
// localTime does not upset
task automatic check_poll_gap(string label, int llid, int unsigned first_ts, int unsigned next_ts, int units);
  longint interval = longint'(next_ts - first_ts);
  longint low = longint'(units - 1) * POLL_UNIT_TQ - PASS_SPREAD_TQ;
  longint high = longint'(units) * POLL_UNIT_TQ + dba_cycle + PASS_SPREAD_TQ;
  check(interval > low && interval <= high, $sformatf("%s: LLID %0d polled %0d TQ after its previous poll, expected %0d to %0d",
                                                      label, llid, interval, low + 1, high));
endtask

function automatic int unsigned last_poll_ts(int llid);
  for (int i = pma.grant_log[llid].size() - 1; i >= 0; i--)
    if (!pma.grant_log[llid][i].ack) return pma.grant_log[llid][i].ts;
  return 0;
endfunction

// Passes counted over a span of localTime from the end of the next pass,
// whose boundary latched the DBA_CYCLE in force
task automatic count_passes(int span_tq, output int passes);
  logic [31:0] first, last;
  longint start = cycle;
  apb.read(A_DBA_PASSES, last);
  do begin
    wait_cycles(20);
    apb.read(A_DBA_PASSES, first);
  end while (first == last && cycle - start < 200_000);
  check(first != last, "no allocation pass ended in 200,000 cycles");
  wait_cycles(span_tq * 5 / 4);
  apb.read(A_DBA_PASSES, last);
  passes = int'(last - first);
endtask

// DBA_CYCLE writes outside 15,625 to 125,000, whole or by byte strobes, store
// the nearer limit
task automatic dba_cycle_clamp();
  clamp_case_t cases[$] = '{
      '{32'd62_500, 32'h0000_0000, 4'hF, 32'd15_625},
      '{32'd62_500, 32'd15_624, 4'hF, 32'd15_625},
      '{32'd62_500, 32'd15_625, 4'hF, 32'd15_625},
      '{32'd62_500, 32'd125_000, 4'hF, 32'd125_000},
      '{32'd62_500, 32'd125_001, 4'hF, 32'd125_000},
      '{32'd62_500, 32'h0002_0000, 4'hF, 32'd125_000},
      '{32'd62_500, 32'h8000_0000, 4'hF, 32'd125_000},
      '{32'd62_500, 32'h8000_F424, 4'hF, 32'd125_000},
      '{32'd62_500, 32'hFFFF_FFFF, 4'hF, 32'd125_000},
      '{32'd62_500, 32'h8000_0000, 4'b1000, 32'd125_000},
      '{32'd62_500, 32'h0001_0000, 4'b0100, 32'd125_000},
      '{32'd125_000, 32'h0000_0000, 4'b0100, 32'd59_464},
      '{32'd15_625, 32'h0000_0000, 4'b0001, 32'd15_625},
      '{32'd15_625, 32'h0000_FF00, 4'b0001, 32'd15_625}};
  logic [31:0] value, unused;
  bit error;
  foreach (cases[c]) begin
    apb.write(A_DBA_CYCLE, cases[c].stored);
    apb.access(1'b1, A_DBA_CYCLE, cases[c].data, cases[c].strobes, unused, error);
    apb.read(A_DBA_CYCLE, value);
    check(!error && value == cases[c].expected,
          $sformatf("DBA_CYCLE at %0d, written 0x%08h with strobes %4b, reads %0d, expected %0d", cases[c].stored,
                    cases[c].data, cases[c].strobes, value, cases[c].expected));
  end
  $display("RESULT: poll_limits dba_cycle_writes=%0d", cases.size());
endtask

// Idle eligible LLIDs are polled at min(DBA_POLL >> 11, O >> 13) units. The
// values near 2^31 and 2^32 keep 24 units, which a 16-bit or signed form of
// either term would shorten. The last phase sets both registers to all ones,
// for 16,382 units, and moves localTime to just before the poll is due.
task automatic test_poll_limits();
  poll_phase_t phases[$] = '{
      '{32'hFFFF_FFFF, 32'd200_000},
      '{32'h8000_0000, 32'd200_000},
      '{32'h8000_5000, 32'd200_000},
      '{32'h7FFF_FFFF, 32'd200_000},
      '{32'd50_000, 32'hFFFF_FFFF},
      '{32'd50_000, 32'h8000_0000},
      '{32'd50_000, 32'h07FF_C001}};
  bit done;
  int llids[2], passes, least, most, polls, units, span;
  int unsigned first_ts[2], target;
  longint from_cycle, to_cycle;
  counters_t first_counts, last_counts, delta;
  set_limit(4_000_000);
  cfg_disc_period = 20_000;
  dba_start(200_000, llid_cfg(1'b1, 100, 1000));
  bring_up(2, 1, 2000, 12_000, 1000, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  for (int k = 0; k < 2; k++) llids[k] = bm_dpi_onu_link_llid(k, 0);

  // Clamped DBA_CYCLE, written and in use. From the end of a pass, 130,000
  // TQ hold one boundary at 125,000 TQ and 62,500 TQ hold four at 15,625.
  dba_cycle_clamp();
  apb.write(A_DBA_CYCLE, 32'hFFFF_FFFF);
  dba_cycle = 125_000;
  count_passes(130_000, passes);
  check(passes == 1, $sformatf("%0d passes in 130,000 TQ after DBA_CYCLE 0xFFFFFFFF", passes));
  apb.write(A_DBA_CYCLE, 32'h0);
  dba_cycle = 15_625;
  count_passes(62_500, passes);
  check(passes >= 3 && passes <= 5, $sformatf("%0d passes in 62,500 TQ after DBA_CYCLE 0", passes));
  read_counters(first_counts);

  // Polls at 24 units in every phase
  set_dba(15_625, phases[0].poll);
  apb.write(A_ONU_TIMEOUT, phases[0].timeout);
  wait_cycles(26 * POLL_UNIT_TQ * 5 / 4 + 2 * dba_cycle * 5 / 4);
  span = 60 * POLL_UNIT_TQ;
  foreach (phases[p]) begin
    apb.write(A_DBA_POLL, phases[p].poll);
    apb.write(A_ONU_TIMEOUT, phases[p].timeout);
    units = poll_threshold(phases[p].poll, phases[p].timeout);
    from_cycle = cycle;
    wait_cycles(span * 5 / 4);
    to_cycle = cycle;
    foreach (llids[k]) begin
      check_poll_intervals(llids[k], from_cycle, to_cycle, units,
                           $sformatf("DBA_POLL 0x%08h, ONU_TIMEOUT 0x%08h", phases[p].poll, phases[p].timeout), least,
                           most, polls);
      check(polls >= 2, $sformatf("DBA_POLL 0x%08h, ONU_TIMEOUT 0x%08h: LLID %0d polled %0d times in %0d TQ",
                                  phases[p].poll, phases[p].timeout, llids[k], polls, span));
    end
    $display("RESULT: poll_limits dba_poll=0x%08h onu_timeout=0x%08h units=%0d", phases[p].poll, phases[p].timeout,
             units);
  end

  // Both registers at all ones. The ONUs' own timeout outlasts the real time
  // without a GATE.
  for (int k = 0; k < 2; k++)
    bm_dpi_onu_timing(k, cfg_laser_on, cfg_laser_off, cfg_sync_time, 2_000_000, 1000, 8, 64'h03FF_FFFF_FFFF_FFFF);
  apb.write(A_DBA_POLL, 32'hFFFF_FFFF);
  apb.write(A_ONU_TIMEOUT, 32'hFFFF_FFFF);
  units = poll_threshold(32'hFFFF_FFFF, 32'hFFFF_FFFF);
  wait_cycles(2 * dba_cycle * 5 / 4);
  foreach (llids[k]) first_ts[k] = last_poll_ts(llids[k]);
  wait_cycles(40_000 * 5 / 4);
  foreach (llids[k]) begin
    check(last_poll_ts(llids[k]) == first_ts[k],
          $sformatf("DBA_POLL and ONU_TIMEOUT all ones: LLID %0d polled within 40,000 TQ", llids[k]));
  end

  // Just before the first LLID's poll falls due
  target = $signed(first_ts[0] - first_ts[1]) < 0 ? first_ts[0] : first_ts[1];
  target = target + units * POLL_UNIT_TQ - 3 * dba_cycle;
  preset_local_time(target & ~32'd3);
  wait_cycles(dba_cycle * 5 / 4);
  foreach (llids[k])
    check(last_poll_ts(llids[k]) == first_ts[k],
          $sformatf("DBA_POLL and ONU_TIMEOUT all ones: LLID %0d polled %0d TQ after its previous poll", llids[k],
                    last_poll_ts(llids[k]) - first_ts[k]));
  wait_cycles((4 * dba_cycle + 2 * PASS_SPREAD_TQ) * 5 / 4);
  foreach (llids[k]) begin
    check(last_poll_ts(llids[k]) != first_ts[k],
          $sformatf("DBA_POLL and ONU_TIMEOUT all ones: LLID %0d not polled %0d units after its previous poll",
                    llids[k], units));
    if (last_poll_ts(llids[k]) != first_ts[k])
      check_poll_gap("DBA_POLL and ONU_TIMEOUT all ones", llids[k], first_ts[k], last_poll_ts(llids[k]), units);
  end
  $display("RESULT: poll_limits dba_poll=0xffffffff onu_timeout=0xffffffff units=%0d", units);

  wait_cycles(10_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  for (int k = 0; k < 2; k++) check(bm_dpi_onu_count(k, ONU_TIMEOUT) == 0, $sformatf("ONU %0d timed out", k));
  check(delta[EV_DEREG] == 0, $sformatf("DEREG %0d, expected none", delta[EV_DEREG]));
  check_clean(delta);
endtask

// LARGEST BURST OVERHEADS, LEADS AND GRANT LENGTHS

// Gap after a window of either rate, with the configuration mirrored here
function automatic int limit_gap(bit rate_1g, int win_tol, int rx_reset_lead);
  int lead = reset_lead_tq(win_tol, rx_reset_lead);
  int terms[4] = '{(rate_1g ? cfg_laser_off_1g : cfg_laser_off) + cfg_guard, 2 * win_tol,
                   rate_1g ? 0 : win_tol + 4 - cfg_laser_on - cfg_sync_time, lead + win_tol + 7};
  int gap = 0;
  foreach (terms[i]) if (terms[i] > gap) gap = terms[i];
  return gap;
endfunction

function automatic int disc_length(bit rate_1g, int disc_len);
  int need = rate_1g ? cfg_laser_on_1g + cfg_sync_time_1g + 51 : cfg_laser_on + cfg_sync_time + 7;
  if (need > 65_535) need = 65_535;
  return disc_len > need ? disc_len : need;
endfunction

// Opens discovery until count windows have been sent and checks each GATE:
// its length, sync time and rate, its lead, and its distance from the window
// before. A window follows the one before by exactly its gap unless the
// earliest start of the later request, GATE_LEAD + 200 or LEAD + 6 past its
// GATE's timestamp, lies beyond.
task automatic disc_limits(string label, int rate, int count, int disc_len, int gate_lead, int win_tol,
                           int rx_reset_lead);
  int first, lead, tight = 0;
  pma.disc_log.delete();
  cfg_disc_rate = rate;
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait (pma.disc_log.size() >= count);
  apb.write(A_CTRL, ctrl_value(1'b0));
  lead = reset_lead_tq(win_tol, rx_reset_lead);
  for (int i = 0; i < count; i++) begin
    disc_log_t gate = pma.disc_log[i];
    bit rate_1g = gate.flags[4];
    int length = disc_length(rate_1g, disc_len);
    check(gate.flags[3:0] == 4'b1001 && gate.flags[7:5] == 0 && (rate == DISC_RATE_BOTH || rate_1g == (rate == DISC_RATE_1G)),
          $sformatf("%s: discovery GATE flags 0x%02h", label, gate.flags));
    if (i > 0) check(rate != DISC_RATE_BOTH || rate_1g != pma.disc_log[i-1].flags[4],
                     $sformatf("%s: two discovery windows in a row for %s ONUs", label, rate_1g ? "1G" : "10G"));
    check(gate.len == length, $sformatf("%s: %s discovery grant of %0d TQ, expected %0d", label, rate_1g ? "1G" : "10G",
                                        gate.len, length));
    check(gate.sync_time == (rate_1g ? cfg_sync_time_1g : cfg_sync_time),
          $sformatf("%s: %s discovery GATE with sync time %0d", label, rate_1g ? "1G" : "10G", gate.sync_time));
    check($signed(gate.start - gate.ts) >= gate_lead,
          $sformatf("%s: discovery GATE starts %0d TQ after its timestamp, GATE_LEAD %0d", label,
                    $signed(gate.start - gate.ts), gate_lead));
    if (i > 0) begin
      disc_log_t previous = pma.disc_log[i-1];
      bit previous_1g = previous.flags[4];
      longint end_tq = longint'(previous.start) + previous.len + DISC_SPAN_TQ;
      longint spacing = longint'($signed(gate.start - 32'(end_tq)));
      longint gap = limit_gap(previous_1g, win_tol, rx_reset_lead);
      longint earliest = longint'(previous.start) + longint'($signed(gate.ts - previous.start)) +
          (gate_lead + 200 > lead + 6 ? gate_lead + 200 : lead + 6);
      bit exact = end_tq + gap >= earliest;
      tight += exact;
      check(exact ? spacing == gap : spacing >= gap,
            $sformatf("%s: discovery window %0d starts %0d TQ after the end of the %s window before, gap %0d", label, i,
                      spacing, previous_1g ? "1G" : "10G", gap));
    end
  end
  $display("RESULT: overhead_limits %s windows=%0d gap_10g_tq=%0d gap_1g_tq=%0d at_exact_gap=%0d", label, count,
           limit_gap(1'b0, win_tol, rx_reset_lead), limit_gap(1'b1, win_tol, rx_reset_lead), tight);
endtask

task automatic write_overheads(int win_tol, int rx_reset_lead, int gate_lead);
  wait_sched_idle(100_000);
  configure_timing();
  apb.write(A_WIN_TOL, win_tol);
  apb.write(A_RX_RESET_LEAD, rx_reset_lead);
  apb.write(A_GATE_LEAD, gate_lead);
  pma.gate_lead = gate_lead;
  pma.olt_win_tol = win_tol;
endtask

// Discovery windows alone, with every overhead at its largest, so that sums
// of two 16-bit registers need 17 bits
task automatic test_overhead_limits();
  logic [31:0] value;
  set_limit(3_000_000);
  start_up(400_000);
  pma.log_grants = 1'b1;

  // 10G discovery: LASER_ON + SYNC_TIME + 7 past 65,535 gives 65,535
  cfg_laser_on = 65_535;
  cfg_sync_time = 65_535;
  cfg_laser_off = 65_535;
  cfg_guard = 65_535;
  cfg_disc_len = 200;
  cfg_disc_period = 65_535 + DISC_SPAN_TQ + 131_070;
  write_overheads(255, 65_535, 65_535);
  disc_limits("largest 10G overheads", DISC_RATE_10G, 3, 200, 65_535, 255, 65_535);

  // Both rates in turn. The 1G overheads clamp at 16,383, and the laser off
  // times and GUARD make both gaps 131,070 TQ.
  cfg_laser_on = 32;
  cfg_sync_time = 50;
  cfg_laser_on_1g = 65_535;
  cfg_sync_time_1g = 65_535;
  cfg_laser_off_1g = 65_535;
  cfg_disc_len = 0;
  cfg_disc_period = 32_817 + DISC_SPAN_TQ + 131_070;
  write_overheads(255, 16, 625);
  apb.read(A_LASER_ON_1G, value);
  check(value == 16_383, $sformatf("LASER_ON_1G written 65,535 reads %0d", value));
  apb.read(A_SYNC_TIME_1G, value);
  check(value == 16_383, $sformatf("SYNC_TIME_1G written 65,535 reads %0d", value));
  apb.read(A_LASER_OFF_1G, value);
  check(value == 65_535, $sformatf("LASER_OFF_1G written 65,535 reads %0d", value));
  cfg_laser_on_1g = 16_383;
  cfg_sync_time_1g = 16_383;
  disc_limits("largest 1G overheads", DISC_RATE_BOTH, 4, 0, 625, 255, 16);
  check(pma.gate_late == 0 && pma.gates == pma.gates_disc,
        $sformatf("%0d GATEs, %0d of them discovery GATEs and %0d late", pma.gates, pma.gates_disc, pma.gate_late));
endtask

// ONUs with the reset overheads register through discovery and REGISTER_ACK
// grants of 65,535 TQ, with GATE_LEAD and RX_RESET_LEAD at 65,535 and WIN_TOL
// at 255, and each sends its frames in host grants of 65,535 TQ
task automatic test_grant_limits();
  logic [31:0] value;
  bit done;
  int llids[2], rtts[2], gap, tight;
  int unsigned starts[$], stops[$];
  int frames_sent;
  counters_t first_counts, last_counts, delta;
  set_limit(3_000_000);
  start_up(4_000_000);
  pma.log_grants = 1'b1;
  cfg_disc_len = 65_535;
  cfg_disc_period = 150_000;
  cfg_disc_rate = DISC_RATE_10G;
  write_overheads(255, 65_535, 65_535);
  apb.write(A_ACK_LEN, 65_535);
  read_counters(first_counts);
  bring_up(2, 1, 2000, 18_000, 1000, 3_000_000, done);
  apb.write(A_CTRL, ctrl_value(1'b0));
  for (int k = 0; k < 2; k++) begin
    llids[k] = bm_dpi_onu_link_llid(k, 0);
    apb.read(A_RTT + 16'(4 * llids[k]), value);
    rtts[k] = value[15:0];
    foreach (pma.grant_log[llids[k]][g])
      if (pma.grant_log[llids[k]][g].ack)
        check(pma.grant_log[llids[k]][g].len == 65_535,
              $sformatf("REGISTER_ACK grant of %0d TQ for LLID %0d, ACK_LEN 65,535", pma.grant_log[llids[k]][g].len,
                        llids[k]));
    pma.grant_log[llids[k]].delete();
  end

  // Two host grants of 65,535 TQ to each ONU, 30 frames queued with each
  for (int r = 0; r < 2; r++)
    for (int k = 0; k < 2; k++) begin
      for (int f = 0; f < 30; f++) void'(bm_dpi_onu_enqueue(k, 0, random_frame()));
      frames_sent += 30;
      host_grant(llids[k], 65_535);
    end
  wait_upstream(2_000_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  wait_sched_idle(200_000);
  wait_cycles(2000);

  for (int k = 0; k < 2; k++)
    foreach (pma.grant_log[llids[k]][g]) begin
      int unsigned at = pma.grant_log[llids[k]][g].start + 32'(rtts[k]);
      int position = starts.size();
      check(pma.grant_log[llids[k]][g].len == 65_535,
            $sformatf("host grant of %0d TQ for LLID %0d, 65,535 written", pma.grant_log[llids[k]][g].len, llids[k]));
      check(pma.grant_log[llids[k]][g].used, $sformatf("LLID %0d sent no burst in its grant of 65,535 TQ", llids[k]));
      while (position > 0 && $signed(starts[position-1] - at) > 0) position--;
      starts.insert(position, at);
      stops.insert(position, at + 32'd65_535);
    end
  check(starts.size() == 4, $sformatf("%0d windows logged for 4 host grants", starts.size()));
  gap = limit_gap(1'b0, 255, 65_535);
  tight = 0;
  for (int i = 1; i < starts.size(); i++) begin
    int spacing = int'($signed(starts[i] - stops[i-1]));
    check(spacing >= gap, $sformatf("host window %0d starts %0d TQ after the end of the one before, gap %0d", i, spacing,
                                    gap));
    tight += spacing == gap;
  end

  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_REG_DONE] == 2 && delta[EV_DEREG] == 0,
        $sformatf("REG_DONE %0d and DEREG %0d, expected 2 and 0", delta[EV_REG_DONE], delta[EV_DEREG]));
  check(delta[EV_DS_GATE_CANCEL] == 0, $sformatf("%0d GATEs cancelled", delta[EV_DS_GATE_CANCEL]));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(pma.gate_late == 0, $sformatf("%0d GATEs started less than GATE_LEAD after their timestamp", pma.gate_late));
  check(pma.overlaps == 0, $sformatf("%0d upstream arrivals overlapped", pma.overlaps));
  check_clean(delta);
  $display("RESULT: overhead_limits host_windows=%0d gap_tq=%0d at_exact_gap=%0d frames=%0d", starts.size(), gap, tight,
           frames_sent);
endtask

// ALLOCATION WITH THE LARGEST GATE_LEAD

// With GATE_LEAD at 65,535 every window is placed at least 65,735 TQ ahead and
// H0 is 81,521 TQ, so the horizon stays below H0 and each pass gets the whole
// cycle. Two backlogged LLIDs whose guaranteed parts fit a pass many times
// over are then never left out or trimmed.
task automatic test_lead_limits();
  bit done;
  logic [31:0] status, first_passes, last_passes;
  int llids[2];
  counters_t first_counts, last_counts, delta;
  set_limit(2_500_000);
  cfg_disc_period = 100_000;
  dba_start(1_000_000, llid_cfg(1'b1, 500, 2000));
  set_dba(31_250, DBA_POLL_RESET);
  apb.write(A_GATE_LEAD, 65_535);
  pma.gate_lead = 65_535;
  bring_up(2, 1, 2000, 18_000, 1000, 1_500_000, done);
  apb.write(A_CTRL, 32'h0);
  for (int k = 0; k < 2; k++) begin
    llids[k] = bm_dpi_onu_link_llid(k, 0);
    backlog_frames[llids[k]] = 150;
  end
  start_backlog(2000);

  // Registration windows were charged to the passes that followed them
  wait_cycles(4 * dba_cycle * 5 / 4);
  clear_overload();
  read_counters(first_counts);
  apb.read(A_DBA_PASSES, first_passes);
  for (int i = 0; i < 24; i++) begin
    wait_cycles(dba_cycle * 5 / 4 / 4);
    apb.read(A_DBA_STATUS, status);
    check(!status[DBA_STATUS_OVERLOAD], $sformatf("DBA_STATUS.OVERLOAD set with GATE_LEAD 65,535 at cycle %0d", cycle));
  end
  apb.read(A_DBA_PASSES, last_passes);
  apb.read(A_IRQ_STATUS, status);
  check(!status[IRQ_DBA_OVERLOAD], "IRQ_STATUS.DBA_OVERLOAD set with GATE_LEAD 65,535");
  check(last_passes - first_passes >= 5, $sformatf("%0d passes in six cycles", last_passes - first_passes));
  stop_backlog();
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_US_FRAME] > 0 && sb.us_skipped == 0,
        $sformatf("%0d upstream frames delivered, %0d lost", delta[EV_US_FRAME], sb.us_skipped));
  check(delta[EV_DEREG] == 0 && delta[EV_DS_GATE_CANCEL] == 0, "LLID deregistered or GATE cancelled");
  check(pma.gate_late == 0, $sformatf("%0d GATEs started less than GATE_LEAD after their timestamp", pma.gate_late));
  check_clean(delta);
  $display("RESULT: lead_limits passes=%0d us_frames=%0d", last_passes - first_passes, delta[EV_US_FRAME]);
endtask

// DISPATCH

task automatic run_test_limits(string name, output bit found);
  found = 1'b1;
  case (name)
    "timeout_limits": test_timeout_limits();
    "poll_limits": test_poll_limits();
    "overhead_limits": test_overhead_limits();
    "grant_limits": test_grant_limits();
    "lead_limits": test_lead_limits();
    default: found = 1'b0;
  endcase
endtask
