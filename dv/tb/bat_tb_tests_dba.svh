// ALLOCATOR TESTS

localparam int DBA_CYCLE_RESET = 62_500;
localparam int DBA_POLL_RESET = 312_500;
localparam int POLL_UNIT_TQ = 2048;
localparam int FIRST_BOUNDARY_FIFTHS = 1024;  // the first cycle after the 256-cycle sweep
localparam int CYCLE_TQ_FIFTHS = 4;
// MAC data carried per TQ: 64 of the 66 bits of each block, 10 Gb/s
localparam real DATA_BYTES_PER_TQ = 160.0 / 8.0;
localparam real FEC_RATE = 27.0 / 31.0;

// A pass offers its last request within 4,096 cycles of its boundary, and the
// GATE queue drains within 200 TQ, so every GATE of a pass leaves this soon
// after the boundary. The last 100 TQ cover grouping and the MAC's choice.
localparam int PASS_SPREAD_TQ = 4096 * 4 / 5 + 200 + 100;

int     dba_cycle = DBA_CYCLE_RESET;  // last DBA_CYCLE written
int     backlog_frames[256];  // queue depth kept per LLID, zero for none
int     backlog_len[256];  // frame length without FCS, zero for random
int     backlog_random_max = 1996;
bit     backlog_on;
int     backlog_running;
bit     horizon_watch;
longint horizon_now;
longint horizon_max;
longint horizon_max_cycle;
longint busy_rise[$];  // localTime in fifths, not wrapped
longint busy_fall[$];
bit     busy_last;
longint busy_read_cycle = -100;
int     exact_fits;

// COMMON STEPS

function automatic logic [31:0] llid_cfg(bit admin, int guaranteed, int maximum);
  return {admin, 15'(maximum), 1'b0, 15'(guaranteed)};
endfunction

// T(b) of the allocation rules, from the model's grant arithmetic
function automatic int grant_tq(longint bytes);
  return bm_dpi_report_grant_tq(int'(bytes), cfg_laser_on, cfg_sync_time);
endfunction

function automatic int gap_tq();
  return cfg_laser_off + cfg_guard;
endfunction

// H0: the largest RTT plus the 4,096 cycles a pass may take
function automatic int earliest_arrival_tq();
  return pma.gate_lead + 200 + 12_509 + 3_277;
endfunction

// Poll threshold in units of 2,048 TQ, the timeout clamped as discovery does
function automatic int poll_threshold(int unsigned poll_tq, int unsigned timeout_tq);
  int unsigned clamped;
  clamped = timeout_tq < 32'h07FF_C000 ? timeout_tq : 32'h07FF_C000;
  return (poll_tq >> 11) < (clamped >> 13) ? int'(poll_tq >> 11) : int'(clamped >> 13);
endfunction

// localTime in fifths since its zero, not wrapped
function automatic longint now_fifths();
  return (cycle - time_origin) * CYCLE_TQ_FIFTHS;
endfunction

function automatic longint cycles_to_tq(longint cycles);
  return cycles * 4 / 5;
endfunction

// Pass of a GATE timestamp while DBA_CYCLE has kept its reset value, and the
// GATE's distance from that pass's boundary
function automatic int pass_of(int unsigned ts, output int offset_tq);
  longint since, length;
  int pass;
  since = longint'(ts) * 5 - FIRST_BOUNDARY_FIFTHS;
  length = longint'(dba_cycle) * 5;
  pass = int'(since / length);
  offset_tq = int'((since - longint'(pass) * length) / 5);
  return pass;
endfunction

function automatic int current_pass();
  int offset;
  return pass_of(local_tq(), offset);
endfunction

function automatic longint boundary_fifths(int pass);
  return FIRST_BOUNDARY_FIFTHS + longint'(pass) * dba_cycle * 5;
endfunction

// OLT line bit of a localTime in fifths
function automatic longint line_bit(longint fifths);
  return time_origin * CYCLE_LINE_BITS + fifths * 33;
endfunction

task automatic wait_fifths(longint fifths);
  while (now_fifths() < fifths) @(posedge clk);
endtask

task automatic write_llid_cfg_all(logic [31:0] value);
  for (int n = 0; n < 256; n++) apb.write(A_LLID_CFG + 16'(4 * n), value);
endtask

task automatic set_dba(int cycle_tq, int poll_tq);
  apb.write(A_DBA_CYCLE, cycle_tq);
  apb.write(A_DBA_POLL, poll_tq);
  dba_cycle = cycle_tq;
endtask

// Reset and timing as for every top test, every LLID_CFG word set before any
// LLID registers, and the grant log on
task automatic dba_start(int onu_timeout, logic [31:0] cfg_word, int unsigned start_tq = 0);
  start_up(onu_timeout, start_tq);
  write_llid_cfg_all(cfg_word);
  pma.log_grants = 1'b1;
endtask

// Sets the MPCP timeout of the OLT and of every ONU of the model
task automatic set_onu_timeout(int timeout);
  cfg_onu_timeout = timeout;
  apb.write(A_ONU_TIMEOUT, timeout);
  for (int k = 0; k < pma.onus; k++)
    bm_dpi_onu_timing(k, cfg_laser_on, cfg_laser_off, cfg_sync_time, timeout, 1000, 8, 64'h03FF_FFFF_FFFF_FFFF);
endtask

task automatic clear_overload();
  apb.write(A_IRQ_STATUS, 32'h1 << IRQ_DBA_OVERLOAD);
endtask

// BACKLOG

function automatic int backlog_frame(int llid);
  if (backlog_len[llid] > 0) return bm_dpi_frame_new(backlog_len[llid], longint'(rng.next()));
  return random_frame(60, backlog_random_max);
endfunction

// Tops up each registered link's queue to its depth whenever it falls below
// three quarters of it
task automatic keep_backlog(int period_cycles);
  backlog_running++;
  while (backlog_on) begin
    for (int k = 0; k < pma.onus; k++)
      for (int l = 0; l < 2; l++) begin
        int llid, depth;
        if (bm_dpi_onu_link_state(k, l) != 2) continue;
        llid = bm_dpi_onu_link_llid(k, l);
        depth = backlog_frames[llid];
        if (depth == 0 || bm_dpi_onu_link_queue(k, l) >= depth * 3 / 4) continue;
        while (bm_dpi_onu_link_queue(k, l) < depth) void'(bm_dpi_onu_enqueue(k, l, backlog_frame(llid)));
      end
    wait_cycles(period_cycles);
  end
  backlog_running--;
endtask

task automatic start_backlog(int period_cycles);
  backlog_on = 1'b1;
  fork
    keep_backlog(period_cycles);
  join_none
endtask

task automatic stop_backlog();
  backlog_on = 1'b0;
  wait (backlog_running == 0);
endtask

// SCHEDULE HORIZON
// A read-only probe of bat_grant's o_horizon port (next_free less localTime)
// at the bat_olt level
`ifndef BAT_NETLIST
always @(posedge clk) begin
  if (horizon_watch && rst_n) begin
    horizon_now = longint'(dut.u_grant.o_horizon);
    if (horizon_now > horizon_max) begin
      horizon_max = horizon_now;
      horizon_max_cycle = cycle;
    end
  end
end
`endif

// PASS OBSERVATION

// Reads DBA_STATUS back to back for a number of cycles and records the
// localTime of each setup cycle at which BUSY was seen to rise or fall. An
// edge counts only against a read at most 16 cycles earlier, so calls that
// follow each other closely lose none.
task automatic watch_busy(int cycles);
  logic [31:0] status;
  longint setup, stop_cycle;
  bit seen;
  stop_cycle = cycle + cycles;
  while (cycle < stop_cycle) begin
    setup = now_fifths() + CYCLE_TQ_FIFTHS;
    seen = cycle - busy_read_cycle <= 16;
    apb.read(A_DBA_STATUS, status);
    if (seen && status[DBA_STATUS_BUSY] && !busy_last) busy_rise.push_back(setup);
    if (seen && !status[DBA_STATUS_BUSY] && busy_last) busy_fall.push_back(setup);
    busy_last = status[DBA_STATUS_BUSY];
    busy_read_cycle = cycle;
  end
endtask

// Waits for BUSY to rise and returns the localTime of the read that saw it
task automatic next_pass_start(output longint rise);
  int known = busy_rise.size();
  while (busy_rise.size() == known) watch_busy(50);
  rise = busy_rise[busy_rise.size()-1];
endtask

// UPSTREAM EFFICIENCY

// 64 backlogged ONUs share the excess of a 1 ms cycle. The payload is counted
// from the bursts whose delimiters arrive in a stretch of upstream time as long
// as the measured passes, starting at the earliest arrival of the first one.
task automatic test_dba_efficiency();
  bit done;
  int onus, passes, first_pass, disc_gates, served;
  longint from_fifths, to_fifths, least, most, scheduled;
  real capacity, efficiency;
  logic [31:0] passes_start, passes_end, drops_start, drops_end, irq, status;
  counters_t first_counts, last_counts, delta;
  set_limit(5_000_000);
  if (!$value$plusargs("onus=%d", onus)) onus = 64;
  if (!$value$plusargs("passes=%d", passes)) passes = 16;
  cfg_disc_period = 60_000;
  cfg_disc_len = 20_000;
  dba_start(250_000, llid_cfg(1'b1, 64, 32767));
  bring_up(onus, 1, 0, 20_000, 1000, 2_500_000, done);
  apb.write(A_CTRL, 32'h0);
  for (int llid = 0; llid < 256; llid++) backlog_frames[llid] = 60;
  start_backlog(5000);

  // Four cycles for the last discovery window to close and the queues to fill
  first_pass = current_pass() + 5;
  wait_fifths(boundary_fifths(first_pass) - dba_cycle * 5 / 2);
  from_fifths = boundary_fifths(first_pass) + longint'(earliest_arrival_tq()) * 5;
  to_fifths = from_fifths + longint'(passes) * dba_cycle * 5;
  pma.payload_from = line_bit(from_fifths);
  pma.payload_to = line_bit(to_fifths);
  disc_gates = pma.gates_disc;
  read_counters(first_counts);
  apb.read(A_DBA_PASSES, passes_start);
  apb.read(A_DBA_RPT_DROP, drops_start);
  clear_overload();

  wait_fifths(to_fifths + 2000 * 5);
  apb.read(A_DBA_PASSES, passes_end);
  apb.read(A_DBA_RPT_DROP, drops_end);
  apb.read(A_IRQ_STATUS, irq);
  apb.read(A_DBA_STATUS, status);
  check(pma.gates_disc == disc_gates, "a discovery GATE was sent while efficiency was measured");
  if (pma.disc_log.size() > 0)
    check(longint'(pma.disc_log[pma.disc_log.size()-1].start) * 5 + (cfg_disc_len + DISC_SPAN_TQ) * 5 < from_fifths,
          "a discovery window reaches into the measured stretch");

  // Capacity is the MAC data rate times 27/31 over the stretch
  capacity = real'(passes) * dba_cycle * DATA_BYTES_PER_TQ * FEC_RATE;
  efficiency = real'(pma.payload_bytes) / capacity;
  least = -1;
  most = 0;
  served = 0;
  scheduled = 0;
  for (int k = 0; k < onus; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0);
    if (llid < 0) continue;
    if (least < 0 || pma.payload_llid[llid] < least) least = pma.payload_llid[llid];
    if (pma.payload_llid[llid] > most) most = pma.payload_llid[llid];
    served += pma.payload_llid[llid] > 0;
    for (int i = 0; i < pma.grant_log[llid].size(); i++)
      if (pma.grant_log[llid][i].used && pma.grant_log[llid][i].bd_cycle >= pma.payload_from / CYCLE_LINE_BITS &&
          pma.grant_log[llid][i].bd_cycle < pma.payload_to / CYCLE_LINE_BITS)
        scheduled += pma.grant_log[llid][i].len + gap_tq();
  end
  $display("RESULT: dba_efficiency payload_bytes=%0d capacity_bytes=%0.0f efficiency=%0.4f passes=%0d onus=%0d bursts=%0d frames=%0d llid_bytes_min=%0d llid_bytes_max=%0d",
           pma.payload_bytes, capacity, efficiency, passes, onus, pma.payload_bursts, pma.payload_frames, least, most);
  $display("RESULT: dba_efficiency footprints_of_stretch=%0.4f payload_of_granted_time=%0.4f", real'(scheduled) /
               (real'(passes) * dba_cycle), real'(pma.payload_bytes) / (real'(scheduled) * DATA_BYTES_PER_TQ * FEC_RATE));
  check(efficiency >= 0.80, $sformatf("upstream payload %0.4f of the FEC-reduced capacity, target 0.80", efficiency));
  check(served == onus, $sformatf("only %0d of %0d backlogged ONUs carried payload", served, onus));
  check(passes_end - passes_start >= passes && passes_end - passes_start <= passes + 2,
        $sformatf("DBA_PASSES advanced by %0d over %0d cycles of %0d TQ", passes_end - passes_start, passes + 2,
                  dba_cycle));
  check(drops_end == drops_start, $sformatf("%0d REPORTs dropped by the allocator", drops_end - drops_start));
  check(!irq[IRQ_DBA_OVERLOAD] && !status[DBA_STATUS_OVERLOAD],
        "an LLID was left out although every guaranteed part fits in the cycle");

  // Every frame of the measured bursts reaches the client
  stop_backlog();
  wait_upstream(1_500_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check_clean(delta);
endtask

// EXACT-FIT GRANT

// One frame is queued right after a burst of its LLID. The next pass polls,
// that burst reports the frame as R bytes, and the pass after grants exactly
// T(R), in which the frame arrives with a REPORT of zero.
function automatic void exact_fit_check(int llid, int frame_bytes, grant_log_t polled, grant_log_t fitted);
  int report, expected, poll;
  report = frame_bytes + 20;
  expected = grant_tq(report);
  poll = grant_tq(0);
  check(polled.len == poll && polled.frames == 0 && polled.report == report,
        $sformatf("LLID %0d: poll grant %0d TQ (T(0) = %0d) carried %0d frames and REPORT %0d, expected %0d",
                  llid, polled.len, poll, polled.frames, polled.report, report));
  check(fitted.len == expected,
        $sformatf("LLID %0d: grant %0d TQ after a REPORT of %0d bytes, T(%0d) = %0d", llid, fitted.len, report, report,
                  expected));
  check(fitted.index == 0 && fitted.frames == 1 && fitted.bytes == frame_bytes && fitted.report == 0,
        $sformatf("LLID %0d: grant of %0d TQ carried %0d frame(s) of %0d bytes and REPORT %0d, expected the %0d-byte frame and 0",
                  llid, fitted.len, fitted.frames, fitted.bytes, fitted.report, frame_bytes));
  if (polled.len == poll && fitted.len == expected && fitted.frames == 1) exact_fits++;
  $display("RESULT: dba_exact_fit llid=%0d frame_bytes=%0d report=%0d grant_tq=%0d expected_tq=%0d frames=%0d",
           llid, frame_bytes, report, fitted.len, expected, fitted.frames);
endfunction

// Every ONU runs its share of the cases in turn, each ONU stepped by one loop
task automatic exact_fit_run(int onus, int sizes[$]);
  int next[MAX_ONUS], first[MAX_ONUS], llid[MAX_ONUS], waited[MAX_ONUS];
  longint launched[MAX_ONUS];
  bit queued[MAX_ONUS];
  int finished;
  for (int k = 0; k < onus; k++) begin
    next[k] = k;
    llid[k] = bm_dpi_onu_link_llid(k, 0);
    launched[k] = pma.llid_burst_cycle[llid[k]];
  end
  finished = 0;
  while (finished < onus) begin
    wait_cycles(20);
    finished = 0;
    for (int k = 0; k < onus; k++) begin
      if (next[k] >= sizes.size()) begin
        finished++;
        continue;
      end
      if (!queued[k]) begin
        if (pma.llid_burst_cycle[llid[k]] == launched[k]) continue;
        first[k] = pma.grant_log[llid[k]].size();
        void'(bm_dpi_onu_enqueue(k, 0, bm_dpi_frame_new(sizes[next[k]] - 4, longint'(rng.next()))));
        queued[k] = 1'b1;
        waited[k] = 0;
        continue;
      end
      waited[k] += 20;
      if (pma.grant_log[llid[k]].size() >= first[k] + 2 && pma.grant_log[llid[k]][first[k]+1].used) begin
        exact_fit_check(llid[k], sizes[next[k]], pma.grant_log[llid[k]][first[k]], pma.grant_log[llid[k]][first[k]+1]);
      end else if (waited[k] < 300_000) begin
        continue;
      end else begin
        check(0, $sformatf("LLID %0d: no second grant and burst within 300,000 cycles of a %0d-byte frame",
                           llid[k], sizes[next[k]]));
      end
      next[k] += onus;
      queued[k] = 1'b0;
      launched[k] = pma.llid_burst_cycle[llid[k]];
    end
  end
endtask

task automatic test_dba_exact_fit();
  bit done;
  int onus, sizes[$];
  counters_t first_counts, last_counts, delta;
  set_limit(2_500_000);
  if (!$value$plusargs("onus=%d", onus)) onus = 4;
  cfg_disc_period = 20_000;
  // Gb of 64,000 bytes covers any frame, so the grant is the REPORT's T(R)
  dba_start(200_000, llid_cfg(1'b1, 4000, 8000));
  set_dba(31_250, 4096);
  bring_up(onus, 1, 0, 20_000, 700, 1_500_000, done);
  apb.write(A_CTRL, 32'h0);
  wait_cycles(60_000);
  read_counters(first_counts);

  // Frames with FCS at each end of the range and on either side of a codeword
  // end (27, 54 and 81 data blocks), and four random ones
  sizes = '{64, 65, 72, 112, 113, 120, 328, 329, 544, 545, 1000, 1518, 1519, 1996, 1999, 2000};
  for (int i = 0; i < 4; i++) sizes.push_back(rng.range(64, 2000));
  exact_fit_run(onus, sizes);

  wait_upstream(300_000, done);
  check(done, "upstream frames not delivered");
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(exact_fits == sizes.size(), $sformatf("%0d of %0d frames had an exact grant", exact_fits, sizes.size()));
  check(sb.us_skipped == 0 && sb.us_matched == sizes.size(),
        $sformatf("%0d frames delivered and %0d lost, %0d queued", sb.us_matched, sb.us_skipped, sizes.size()));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check_clean(delta);
  $display("RESULT: dba_exact_fit cases=%0d exact=%0d", sizes.size(), exact_fits);
endtask

// GUARANTEED AND MAXIMUM RATES

// Four groups of four backlogged LLIDs in a 1 ms cycle: a large guarantee
// with the maximum at the guarantee, a medium guarantee with no cap, a small
// guarantee with a low cap, and excess only. Each group takes every fourth
// LLID in rotation order, the last one in the first group, so every group has
// an LLID near each end of the schedule. Each group sends frames of one
// length, and each guarantee is a whole number of those frames in REPORT units
// (length with FCS plus 20), so the guaranteed part of a grant carries exactly
// that many frames. A grant of at most T(Mb) carries at most Mb + 27 - 9n
// bytes in n frames with FCS, because the ONU gets at most two data blocks
// past D(Mb) from the TQ rounding, and each frame takes (bytes + 9) / 8 blocks
// rounded up behind the 10-block REPORT.
task automatic test_dba_rates();
  localparam int GROUPS = 4;
  int guaranteed[GROUPS] = '{769, 255, 25, 0};  // 128-byte units
  int maximum[GROUPS] = '{769, 32767, 150, 32767};
  int length[GROUPS] = '{1514, 996, 296, 508};  // without FCS
  int depth[GROUPS] = '{140, 160, 130, 260};
  bit done;
  int onus, passes, first_pass, group, offset, pass, gb, mb, llid, rank;
  int group_of[256];
  int grants_in_pass[256][64];
  longint footprint[64], units[256], bytes[256];
  int served[256], capped[256], footprint_min, footprint_max;
  logic [31:0] irq, status;
  counters_t first_counts, last_counts, delta;
  string line;
  set_limit(4_500_000);
  if (!$value$plusargs("passes=%d", passes)) passes = 24;
  if (passes > 64) passes = 64;
  onus = 16;
  cfg_disc_period = 30_000;
  cfg_disc_len = 2_000;
  dba_start(1_000_000, llid_cfg(1'b1, 64, 32767));
  bring_up(onus, 1, 0, 20_000, 500, 1_500_000, done);
  apb.write(A_CTRL, 32'h0);
  for (int k = 0; k < onus; k++) begin
    llid = bm_dpi_onu_link_llid(k, 0);
    rank = 0;
    for (int j = 0; j < onus; j++) rank += bm_dpi_onu_link_llid(j, 0) < llid;
    group = (onus - 1 - rank) % GROUPS;
    group_of[llid] = group;
    apb.write(A_LLID_CFG + 16'(4 * llid), llid_cfg(1'b1, guaranteed[group], maximum[group]));
    backlog_frames[llid] = depth[group];
    backlog_len[llid] = length[group];
  end
  start_backlog(4000);

  first_pass = current_pass() + 6;
  wait_fifths(boundary_fifths(first_pass) - 1000 * 5);
  read_counters(first_counts);
  clear_overload();
  wait_fifths(boundary_fifths(first_pass + passes) + longint'(earliest_arrival_tq() + dba_cycle + 2000) * 5);
  apb.read(A_IRQ_STATUS, irq);
  apb.read(A_DBA_STATUS, status);

  // Every grant of the measured passes, by pass and LLID
  for (int k = 0; k < onus; k++) begin
    llid = bm_dpi_onu_link_llid(k, 0);
    group = group_of[llid];
    gb = 128 * (guaranteed[group] < maximum[group] ? guaranteed[group] : maximum[group]);
    mb = 128 * maximum[group];
    for (int i = 0; i < pma.grant_log[llid].size(); i++) begin
      grant_log_t entry = pma.grant_log[llid][i];
      if (entry.ack) continue;
      pass = pass_of(entry.ts, offset);
      if (pass < first_pass - 2 || pass >= first_pass + passes) continue;
      check(offset <= PASS_SPREAD_TQ,
            $sformatf("GATE for LLID %0d at localTime %0d, %0d TQ after the boundary of pass %0d", llid, entry.ts,
                      offset, pass));
      if (pass < first_pass) continue;
      grants_in_pass[llid][pass-first_pass]++;
      footprint[pass-first_pass] += entry.len + gap_tq();
      check(entry.used, $sformatf("grant of %0d TQ to LLID %0d in pass %0d was not used", entry.len, llid, pass));
      check(entry.len <= grant_tq(mb),
            $sformatf("LLID %0d: grant %0d TQ in pass %0d, above T(Mb) = %0d for Mb = %0d", llid, entry.len, pass,
                      grant_tq(mb), mb));
      check(entry.len >= grant_tq(gb),
            $sformatf("LLID %0d: grant %0d TQ in pass %0d, below T(Gb) = %0d for Gb = %0d", llid, entry.len, pass,
                      grant_tq(gb), gb));
      check(entry.bytes <= mb + 27 - 9 * entry.frames,
            $sformatf("LLID %0d: %0d bytes in %0d frames in one grant, Mb = %0d", llid, entry.bytes, entry.frames, mb));
      units[llid] += entry.units;
      bytes[llid] += entry.bytes;
      served[llid]++;
      capped[llid] += entry.len == grant_tq(mb);
    end
    for (int p = 0; p < passes; p++)
      check(grants_in_pass[llid][p] <= 1,
            $sformatf("LLID %0d has %0d grants in pass %0d", llid, grants_in_pass[llid][p], first_pass + p));

    // Rates over the measured passes
    check(units[llid] >= longint'(passes) * gb,
          $sformatf("LLID %0d (group %0d): %0d bytes in REPORT units over %0d passes, guaranteed %0d a pass (%0.1f)",
                    llid, group, units[llid], passes, gb, real'(units[llid]) / passes));
    check(bytes[llid] <= longint'(passes) * (mb + 18),
          $sformatf("LLID %0d (group %0d): %0d bytes over %0d passes, maximum %0d a pass", llid, group, bytes[llid],
                    passes, mb));
    line = $sformatf("RESULT: dba_rates llid=%0d group=%0d guaranteed_bytes=%0d maximum_bytes=%0d", llid, group, gb,
                     mb);
    $display("%s units_per_pass=%0.1f bytes_per_pass=%0.1f passes_served=%0d/%0d grants_at_maximum=%0d", line,
             real'(units[llid]) / passes, real'(bytes[llid]) / passes, served[llid], passes, capped[llid]);
  end

  // The small capped group must have met its maximum, and no pass may place
  // more than the cycle
  for (int k = 0; k < onus; k++) begin
    llid = bm_dpi_onu_link_llid(k, 0);
    if (group_of[llid] == 2) check(capped[llid] > 0, $sformatf("LLID %0d never reached its maximum grant", llid));
  end
  footprint_min = dba_cycle;
  footprint_max = 0;
  for (int p = 0; p < passes; p++) begin
    check(footprint[p] <= dba_cycle,
          $sformatf("pass %0d placed footprints of %0d TQ, more than DBA_CYCLE", first_pass + p, footprint[p]));
    if (footprint[p] < footprint_min) footprint_min = int'(footprint[p]);
    if (footprint[p] > footprint_max) footprint_max = int'(footprint[p]);
  end
  check(!irq[IRQ_DBA_OVERLOAD] && !status[DBA_STATUS_OVERLOAD],
        "an LLID was left out although the guaranteed parts fit in the cycle");
  $display("RESULT: dba_rates passes=%0d pass_footprint_min=%0d pass_footprint_max=%0d cycle=%0d", passes,
           footprint_min, footprint_max, dba_cycle);

  stop_backlog();
  wait_cycles(100_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check_clean(delta);
endtask

// 256 LLIDS IN A 250 US CYCLE

// 256 backlogged LLIDs need more than two 250 us passes even for their
// REPORT-only footprints, so every pass leaves LLIDs out. Each must still be
// granted within half of ONU_TIMEOUT.
task automatic test_dba_many_llids();
  bit done;
  int timeout, passes, llid, never, worst_llid;
  longint from_cycle, to_cycle, last, gap, worst;
  logic [31:0] irq;
  counters_t first_counts, last_counts, delta;
  set_limit(8_000_000);
  if (!$value$plusargs("passes=%d", passes)) passes = 80;
  cfg_disc_period = 60_000;
  cfg_disc_len = 20_000;
  timeout = 250_000;
  dba_start(timeout, llid_cfg(1'b1, 16, 32767));

  // ONUs join 32 at a time, which keeps discovery collisions few
  for (int group = 0; group < 4; group++) begin
    for (int k = 32 * group; k < 32 * group + 32; k++)
      void'(pma.add_onu(20_000 * (k % 32) / 31, 2, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 500));
    apb.write(A_CTRL, 32'h1);
    wait_both_registered(2, 1_200_000, done);
    check(done, $sformatf("the links of ONUs %0d to %0d not registered", 32 * group, 32 * group + 31));
  end
  apb.write(A_CTRL, 32'h0);
  backlog_random_max = 146;
  for (int n = 0; n < 256; n++) backlog_frames[n] = 8;
  start_backlog(10_000);
  set_dba(15_625, DBA_POLL_RESET);
  wait_cycles(8 * 15_625 * 5 / 4);

  clear_overload();
  read_counters(first_counts);
  from_cycle = cycle;
  wait_cycles(passes * 15_625 * 5 / 4);
  to_cycle = cycle;
  apb.read(A_IRQ_STATUS, irq);

  // Longest stretch without a GATE, the window edges included
  worst = 0;
  worst_llid = -1;
  never = 0;
  for (int k = 0; k < 128; k++)
    for (int l = 0; l < 2; l++) begin
      llid = bm_dpi_onu_link_llid(k, l);
      if (llid < 0) begin
        never++;
        continue;
      end
      last = from_cycle;
      for (int i = 0; i < pma.grant_log[llid].size(); i++) begin
        if (pma.grant_log[llid][i].gate_cycle < from_cycle || pma.grant_log[llid][i].gate_cycle > to_cycle) continue;
        gap = pma.grant_log[llid][i].gate_cycle - last;
        if (gap > worst) begin
          worst = gap;
          worst_llid = llid;
        end
        last = pma.grant_log[llid][i].gate_cycle;
      end
      if (last == from_cycle) never++;
      if (to_cycle - last > worst) begin
        worst = to_cycle - last;
        worst_llid = llid;
      end
    end
  check(never == 0, $sformatf("%0d LLIDs had no grant in %0d passes", never, passes));
  check(cycles_to_tq(worst) <= timeout / 2,
        $sformatf("LLID %0d went %0d TQ without a grant, half of ONU_TIMEOUT is %0d", worst_llid, cycles_to_tq(worst),
                  timeout / 2));
  check(irq[IRQ_DBA_OVERLOAD], "IRQ_STATUS.DBA_OVERLOAD not set although 256 LLIDs cannot fit in one pass");

  stop_backlog();
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  for (int k = 0; k < 128; k++)
    check(bm_dpi_onu_count(k, ONU_TIMEOUT) == 0, $sformatf("ONU %0d timed out", k));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check(delta[EV_US_FRAME] > 0, "no upstream frame delivered");
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check_clean(delta);
  $display("RESULT: dba_many_llids llids=256 passes=%0d longest_wait_tq=%0d limit_tq=%0d us_frames=%0d", passes,
           cycles_to_tq(worst), timeout / 2, delta[EV_US_FRAME]);
endtask

// HOST GRANTS BESIDE THE ALLOCATOR

longint host_writes[256][$];  // cycle of each host grant write

// Once per allocation cycle, at a random point in it, each host LLID gets a
// grant for its latest REPORT of at most 4,000 TQ
task automatic host_every_cycle(int llids[$], int cycles);
  logic [31:0] report;
  int length, skew;
  for (int c = 0; c < cycles; c++) begin
    skew = rng.range(0, dba_cycle * 5 / 4 - 2000);
    wait_cycles(skew);
    foreach (llids[i]) begin
      apb.read(A_LLID_REPORT + 16'(4 * llids[i]), report);
      length = grant_tq(report > 32'd100_000 ? 100_000 : report);
      host_grant(llids[i], length > 4000 ? 4000 : length);
      host_writes[llids[i]].push_back(cycle);
    end
    wait_cycles(dba_cycle * 5 / 4 - skew);
  end
endtask

// Inserts a placed footprint in timestamp order
function automatic void add_placed(ref longint times[$], ref int footprints[$], input int unsigned ts,
                                   input int footprint);
  int position = times.size();
  while (position > 0 && times[position-1] > longint'(ts)) position--;
  times.insert(position, longint'(ts));
  footprints.insert(position, footprint);
endfunction

// The horizon bound is H0 + DBA_CYCLE + W. W is taken as the largest sum of
// footprints of discovery, REGISTER_ACK and host windows whose GATEs leave
// within DBA_CYCLE plus 400 TQ of each other, which is never below the most
// that those sources place in one allocation cycle.
task automatic test_dba_host_mix();
  bit done, host[256];
  int llids[$], host_llids[$], cycles, late, registered_at;
  int disc_first, disc_count, disc_gap, bound, line_worst, onu, link;
  longint from_cycle, window, worst_line_tq;
  longint other_ts[$];
  int other_footprint[$];
  counters_t first_counts, last_counts, delta;
  set_limit(5_000_000);
  if (!$value$plusargs("passes=%d", cycles)) cycles = 30;
  cfg_disc_period = 100_000;
  cfg_disc_len = 2_000;
  dba_start(250_000, llid_cfg(1'b1, 256, 32767));
  bring_up(8, 1, 0, 20_000, 800, 1_000_000, done);

  // ONUs 4 to 7 are left to the host, which grants them from now on
  for (int k = 4; k < 8; k++) host_llids.push_back(bm_dpi_onu_link_llid(k, 0));
  fork
    host_every_cycle(host_llids, cycles + 3);
  join_none
  for (int k = 0; k < 8; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0);
    backlog_frames[llid] = 40;
    if (k < 4) begin
      llids.push_back(llid);
    end else begin
      host[llid] = 1'b1;
      apb.write(A_LLID_CFG + 16'(4 * llid), llid_cfg(1'b0, 0, 0));
    end
  end
  start_backlog(5000);
  wait_cycles(2 * dba_cycle * 5 / 4);
  read_counters(first_counts);
  from_cycle = cycle;
  disc_first = pma.disc_log.size();
  horizon_max = 0;
  horizon_watch = 1'b1;

  // A ninth ONU joins a third of the way through
  wait_cycles(cycles / 3 * dba_cycle * 5 / 4);
  late = pma.add_onu(10_000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000);
  registered_at = 0;
  while (cycle < from_cycle + longint'(cycles) * dba_cycle * 5 / 4) begin
    if (registered_at == 0 && bm_dpi_onu_link_state(late, 0) == 2) registered_at = int'(cycle - from_cycle);
    wait_cycles(1000);
  end
  wait_cycles(20_000);
  horizon_watch = 1'b0;
  stop_backlog();
  read_counters(last_counts);

  // Footprints placed by the other sources
  for (int i = 0; i < pma.disc_log.size(); i++)
    add_placed(other_ts, other_footprint, pma.disc_log[i].ts, pma.disc_log[i].len + DISC_SPAN_TQ + gap_tq());
  for (int llid = 0; llid < 256; llid++)
    for (int i = 0; i < pma.grant_log[llid].size(); i++)
      if (host[llid] || pma.grant_log[llid][i].ack)
        add_placed(other_ts, other_footprint, pma.grant_log[llid][i].ts, pma.grant_log[llid][i].len + gap_tq());
  window = 0;
  for (int i = 0; i < other_ts.size(); i++) begin
    longint sum = 0;
    for (int j = i; j < other_ts.size() && other_ts[j] - other_ts[i] <= dba_cycle + 400; j++)
      sum += other_footprint[j];
    if (sum > window) window = sum;
  end
  bound = earliest_arrival_tq() + dba_cycle + int'(window);

  // The same bound from the line: each window's end plus the gap, from its GATE
  worst_line_tq = 0;
  for (int llid = 0; llid < 256; llid++) begin
    onu = pma.onu_of_llid(llid, link);
    if (onu < 0) continue;
    for (int i = 0; i < pma.grant_log[llid].size(); i++) begin
      grant_log_t entry = pma.grant_log[llid][i];
      longint reach;
      if (entry.gate_cycle < from_cycle) continue;
      reach = longint'(int'(entry.start - entry.ts)) + longint'($ceil(pma.fiber_rtt_tq(onu))) + LDS_TQ + 1 + entry.len +
          gap_tq();
      if (reach > worst_line_tq) worst_line_tq = reach;
    end
  end
  for (int i = disc_first; i < pma.disc_log.size(); i++) begin
    longint reach = longint'(int'(pma.disc_log[i].start - pma.disc_log[i].ts)) + pma.disc_log[i].len + DISC_SPAN_TQ +
        gap_tq();
    if (reach > worst_line_tq) worst_line_tq = reach;
  end
  check(horizon_max < bound,
        $sformatf("schedule horizon reached %0d TQ at cycle %0d, bound H0 + DBA_CYCLE + W = %0d", horizon_max,
                  horizon_max_cycle, bound));
  check(worst_line_tq < bound,
        $sformatf("a window ends %0d TQ after its GATE's timestamp, bound H0 + DBA_CYCLE + W = %0d", worst_line_tq,
                  bound));

  // Discovery keeps its period and the late ONU registers
  disc_count = pma.disc_log.size() - disc_first;
  disc_gap = 0;
  for (int i = disc_first + 1; i < pma.disc_log.size(); i++)
    if (int'(pma.disc_log[i].ts - pma.disc_log[i-1].ts) > disc_gap)
      disc_gap = int'(pma.disc_log[i].ts - pma.disc_log[i-1].ts);
  check(disc_count >= cycles * dba_cycle / cfg_disc_period - 1,
        $sformatf("%0d discovery GATEs in %0d cycles, DISC_PERIOD %0d", disc_count, cycles, cfg_disc_period));
  check(disc_gap <= cfg_disc_period * 3 / 2,
        $sformatf("%0d TQ between discovery GATEs, DISC_PERIOD %0d", disc_gap, cfg_disc_period));
  check(registered_at > 0, "the ONU that joined during the run did not register");

  // The allocator never grants a host LLID, and every host grant is sent. The
  // count starts just before the first host write of the measured run, when
  // the GATEs of the writes before have long left.
  foreach (host_llids[i]) begin
    int llid = host_llids[i], writes = 0, gates = 0;
    longint counted_from = -1;
    foreach (host_writes[llid][j])
      if (host_writes[llid][j] >= from_cycle) begin
        if (counted_from < 0) counted_from = host_writes[llid][j] - 1;
        writes++;
      end
    for (int j = 0; j < pma.grant_log[llid].size(); j++) gates += pma.grant_log[llid][j].gate_cycle >= counted_from;
    check(counted_from >= 0 && gates == writes,
          $sformatf("LLID %0d without admin enable: %0d GATEs for %0d host grants", llid, gates, writes));
  end

  // Counters up to the end of the run, before the host stops granting
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0 && delta[EV_US_FRAME] > 0,
        $sformatf("%0d upstream frames delivered, %0d lost", delta[EV_US_FRAME], sb.us_skipped));
  check(delta[EV_DEREG] == 0 && delta[EV_REG_DONE] == 1,
        $sformatf("%0d LLIDs deregistered and %0d registered, expected 0 and 1", delta[EV_DEREG], delta[EV_REG_DONE]));
  check(delta[EV_HGRANT_OVERFLOW] == 0 && delta[EV_DS_GATE_CANCEL] == 0, "host grant dropped or GATE cancelled");
  check_clean(delta);
  $display("RESULT: dba_host_mix horizon_max_tq=%0d line_reach_max_tq=%0d bound_tq=%0d others_per_cycle_tq=%0d discovery_gates=%0d late_onu_registered_after_cycles=%0d",
           horizon_max, worst_line_tq, bound, window, disc_count, registered_at);
endtask

// POLLING OF IDLE LLIDS

// Every poll of an idle LLID is a grant of T(0) that returns a REPORT of zero.
// A poll is due once the age since the last grant's boundary reaches
// P = min(DBA_POLL >> 11, min(ONU_TIMEOUT, 2^27 - 2^14) >> 13) units of 2,048 TQ, so two polls'
// boundaries are more than (P - 1) units and at most P units plus one cycle
// apart. Their GATEs leave up to PASS_SPREAD_TQ after each boundary.
task automatic check_poll_intervals(int llid, longint from_cycle, longint to_cycle, int units, string phase,
                                    output int least, output int most, output int polls);
  longint last;
  int interval, low, high;
  low = (units - 1) * POLL_UNIT_TQ - PASS_SPREAD_TQ;
  high = units * POLL_UNIT_TQ + dba_cycle + PASS_SPREAD_TQ;
  last = -1;
  polls = 0;
  least = -1;
  most = 0;
  for (int i = 0; i < pma.grant_log[llid].size(); i++) begin
    grant_log_t entry = pma.grant_log[llid][i];
    if (entry.ack || entry.gate_cycle < from_cycle || entry.gate_cycle >= to_cycle) continue;
    polls++;
    check(entry.len == grant_tq(0) && (!entry.used || (entry.frames == 0 && entry.report == 0)),
          $sformatf("idle LLID %0d: grant %0d TQ (T(0) = %0d), %0d frames, REPORT %0d", llid, entry.len, grant_tq(0),
                    entry.frames, entry.report));
    if (last >= 0) begin
      interval = int'(cycles_to_tq(entry.gate_cycle - last));
      if (interval < least || least < 0) least = interval;
      if (interval > most) most = interval;
      check(interval > low && interval <= high,
            $sformatf("%s: LLID %0d polled %0d TQ after its previous poll, expected %0d to %0d", phase, llid, interval,
                      low + 1, high));
    end
    last = entry.gate_cycle;
  end
  check(last >= 0 && cycles_to_tq(to_cycle - last) <= high,
        $sformatf("%s: LLID %0d not polled in the last %0d TQ", phase, llid,
                  last < 0 ? cycles_to_tq(to_cycle - from_cycle) : cycles_to_tq(to_cycle - last)));
endtask

task automatic test_dba_polling();
  bit done;
  int host_onu, llid, least, most, polls, total, units[2], poll_tq[2], timeout[2], span[2];
  longint from_cycle[2], to_cycle[2];
  string names[2] = '{"DBA_POLL", "ONU_TIMEOUT"};
  counters_t first_counts, last_counts, delta;
  set_limit(5_000_000);
  // Phase 0 polls at DBA_POLL (43 units), phase 1 at the ONU_TIMEOUT limit
  // (24 units)
  poll_tq = '{90_000, 1_000_000};
  timeout = '{600_000, 200_000};
  host_onu = 7;
  cfg_disc_period = 20_000;
  dba_start(timeout[0], llid_cfg(1'b1, 100, 1000));
  bring_up(8, 2, 0, 20_000, 700, 1_500_000, done);
  apb.write(A_CTRL, 32'h0);

  // The last ONU's links are left to a host that never grants them
  for (int l = 0; l < 2; l++) apb.write(A_LLID_CFG + 16'(4 * bm_dpi_onu_link_llid(host_onu, l)), llid_cfg(1'b0, 100, 1000));
  read_counters(first_counts);
  for (int phase = 0; phase < 2; phase++) begin
    if (phase == 1) set_onu_timeout(timeout[1]);
    set_dba(15_625, poll_tq[phase]);
    units[phase] = poll_threshold(poll_tq[phase], timeout[phase]);
    // Polls stamped before the change are not counted
    wait_cycles((units[phase] + 2) * POLL_UNIT_TQ * 5 / 4 + 2 * dba_cycle * 5 / 4);
    from_cycle[phase] = cycle;
    span[phase] = 3 * timeout[phase];
    wait_cycles(span[phase] * 5 / 4);
    to_cycle[phase] = cycle;
  end
  wait_cycles(10_000);

  for (int phase = 0; phase < 2; phase++) begin
    int phase_least = -1, phase_most = 0;
    total = 0;
    for (int k = 0; k < host_onu; k++)
      for (int l = 0; l < 2; l++) begin
        llid = bm_dpi_onu_link_llid(k, l);
        if (llid < 0) begin
          check(0, $sformatf("ONU %0d link %0d lost its LLID", k, l));
          continue;
        end
        least = -1;
        most = 0;
        check_poll_intervals(llid, from_cycle[phase], to_cycle[phase], units[phase],
                             $sformatf("polls at %s", names[phase]), least, most, polls);
        total += polls;
        if (least >= 0 && (least < phase_least || phase_least < 0)) phase_least = least;
        if (most > phase_most) phase_most = most;
      end
    $display("RESULT: dba_polling limit=%s units=%0d span_tq=%0d polls=%0d interval_min_tq=%0d interval_max_tq=%0d",
             names[phase], units[phase], span[phase], total, phase_least, phase_most);
  end

  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  for (int k = 0; k < host_onu; k++)
    check(bm_dpi_onu_count(k, ONU_TIMEOUT) == 0, $sformatf("ONU %0d timed out", k));
  check(bm_dpi_onu_link_state(host_onu, 0) == 0 && bm_dpi_onu_link_state(host_onu, 1) == 0,
        "the links left to the host kept their LLIDs without grants");
  // The host's LLIDs got no allocator grant once admin enable was cleared
  for (int n = 0; n < 256; n++)
    if (pma.llid_owner[n] == host_onu)
      for (int i = 0; i < pma.grant_log[n].size(); i++)
        check(pma.grant_log[n][i].gate_cycle < from_cycle[0],
              $sformatf("LLID %0d without admin enable got a grant of %0d TQ", n, pma.grant_log[n][i].len));
  check(delta[EV_DEREG] == 2, $sformatf("DEREG %0d, expected 2 for the links left to the host", delta[EV_DEREG]));
  check_clean(delta);
endtask

// LOCALTIME WRAP DURING A PASS

// localTime starts 600,000 TQ short of 2^32. Passes are timed from DBA_STATUS,
// and one cycle is stretched so that a boundary falls half a pass before the
// wrap. Three LLIDs are backlogged, with a maximum of 7,936 bytes a pass that
// keeps their queues from emptying, and one is idle and polled.
task automatic test_dba_time_wrap();
  localparam longint WRAP_FIFTHS = 64'd5 << 32;
  bit done, across;
  int idle_llid, stretch, least, most, polls, length_fifths, margin, spacing;
  longint rise, boundary, next, remaining, wrap_rise, wrap_fall, wrap_cycle, from_cycle;
  logic [31:0] passes_before, passes_after;
  counters_t first_counts, last_counts, delta;
  set_limit(2_500_000);
  cfg_disc_period = 20_000;
  pma.strict_time = 1'b1;
  dba_start(400_000, llid_cfg(1'b1, 62, 62), 32'hFFF6_D840);
  set_dba(15_625, 50_000);

  // The first boundary latched the reset cycle before localTime was moved
  // forward, so the next one is due at once
  apb.read(A_DBA_PASSES, passes_before);
  wait_cycles((DBA_CYCLE_RESET + 15_625) * 5 / 4);
  apb.read(A_DBA_PASSES, passes_after);
  check(passes_after - passes_before >= 1,
        $sformatf("DBA_PASSES stayed at %0d for %0d TQ after localTime was moved forward", passes_after,
                  DBA_CYCLE_RESET + 15_625));
  if (passes_after == passes_before) return;
  bring_up(4, 1, 3000, 20_000, 1000, 300_000, done);
  apb.write(A_CTRL, 32'h0);
  for (int k = 0; k < 3; k++) backlog_frames[bm_dpi_onu_link_llid(k, 0)] = 30;
  idle_llid = bm_dpi_onu_link_llid(3, 0);
  start_backlog(4000);
  wait_cycles(30_000);
  read_counters(first_counts);
  from_cycle = cycle;

  // Pass length from two passes
  busy_rise.delete();
  busy_fall.delete();
  watch_busy(2 * 15_625 * 5 / 4 + 200);
  length_fifths = 0;
  foreach (busy_rise[i]) begin
    longint fall = -1;
    foreach (busy_fall[j]) if (fall < 0 && busy_fall[j] > busy_rise[i]) fall = busy_fall[j];
    if (fall > 0 && int'(fall - busy_rise[i]) > length_fifths) length_fifths = int'(fall - busy_rise[i]);
  end
  check(length_fifths > 0, "no allocation pass seen in DBA_STATUS.BUSY");
  margin = length_fifths / 2 > 8 ? length_fifths / 2 : 8;
  check(now_fifths() < WRAP_FIFTHS - 200_000 * 5, "registration took too long to reach the wrap with passes to spare");

  // Stretch one cycle so that its boundary lands half a pass before the wrap.
  // BUSY shows from the cycle after the boundary.
  stretch = 0;
  while (stretch == 0) begin
    next_pass_start(rise);
    boundary = rise - CYCLE_TQ_FIFTHS;
    next = boundary + longint'(dba_cycle) * 5;
    remaining = (WRAP_FIFTHS - margin - next) / 5;
    if (remaining >= 15_625 && remaining < 2 * 15_625) begin
      stretch = int'(remaining);
      apb.write(A_DBA_CYCLE, stretch);
    end
  end
  apb.read(A_DBA_PASSES, passes_before);
  next_pass_start(rise);
  apb.write(A_DBA_CYCLE, 15_625);

  // Passes across the wrap
  busy_rise.delete();
  busy_fall.delete();
  watch_busy(5 * 15_625 * 5 / 4);
  apb.read(A_DBA_PASSES, passes_after);
  across = 1'b0;
  foreach (busy_rise[i]) begin
    longint fall = -1;
    foreach (busy_fall[j]) if (fall < 0 && busy_fall[j] > busy_rise[i]) fall = busy_fall[j];
    if (busy_rise[i] < WRAP_FIFTHS && fall >= WRAP_FIFTHS) begin
      across = 1'b1;
      wrap_rise = busy_rise[i];
      wrap_fall = fall;
    end
  end
  check(across, $sformatf("no pass seen running at the wrap (pass length %0d fifths, boundary aimed %0d fifths before)",
                          length_fifths, margin));
  check(busy_rise.size() >= 4, $sformatf("%0d passes seen in four cycles across the wrap", busy_rise.size()));
  for (int i = 0; i + 1 < busy_rise.size(); i++) begin
    spacing = int'((busy_rise[i+1] - busy_rise[i]) / 5);
    check(spacing >= 15_625 - 4 && spacing <= 15_625 + 4,
          $sformatf("passes %0d TQ apart across the wrap, DBA_CYCLE 15,625", spacing));
  end
  check(passes_after - passes_before >= 5 && passes_after - passes_before <= 7,
        $sformatf("DBA_PASSES advanced by %0d over six boundaries across the wrap", passes_after - passes_before));

  // The pass over the wrap granted every backlogged LLID
  wrap_cycle = time_origin + (wrap_rise - CYCLE_TQ_FIFTHS) / CYCLE_TQ_FIFTHS;
  for (int k = 0; k < 3; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0), seen = 0;
    for (int i = 0; i < pma.grant_log[llid].size(); i++)
      if (pma.grant_log[llid][i].gate_cycle >= wrap_cycle &&
          pma.grant_log[llid][i].gate_cycle < wrap_cycle + PASS_SPREAD_TQ * 5 / 4)
        seen++;
    check(seen == 1, $sformatf("LLID %0d has %0d grants from the pass over the wrap", llid, seen));
  end
  wait_cycles(30_000);

  // The idle LLID is polled at its usual interval across the wrap
  least = -1;
  most = 0;
  dba_cycle = 2 * 15_625;  // the stretched cycle widens the bound once
  check_poll_intervals(idle_llid, from_cycle, cycle, 50_000 >> 11, "polls across the wrap", least, most, polls);
  dba_cycle = 15_625;
  check(polls >= 3, $sformatf("idle LLID %0d polled %0d times", idle_llid, polls));

  stop_backlog();
  wait_upstream(400_000, done);
  check(done, $sformatf("upstream not delivered across the wrap: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check_clean(delta);
  $display("RESULT: dba_time_wrap pass_length_fifths=%0d boundary_before_wrap_fifths=%0d pass_start_tq=%0d pass_end_tq=%0d stretched_cycle=%0d idle_polls=%0d grants_across=%0d",
           length_fifths, WRAP_FIFTHS - (wrap_rise - CYCLE_TQ_FIFTHS),
           $unsigned(32'((wrap_rise - CYCLE_TQ_FIFTHS) / 5)), $unsigned(32'(wrap_fall / 5)), stretch, polls, pma.grants_across_wrap);
endtask

// DATAPATH RESET IN THE MIDDLE OF A PASS

task automatic test_dba_rst();
  bit done, error;
  int timeout, llid0, lost, after_ack, unexpected, tries, delay;
  longint release_cycle;
  logic [31:0] value, status;
  counters_t first_counts, last_counts, delta;
  set_limit(3_000_000);
  cfg_disc_period = 30_000;
  timeout = 100_000;
  dba_start(timeout, llid_cfg(1'b1, 500, 32767));
  set_dba(15_625, DBA_POLL_RESET);
  bring_up(4, 1, 0, 20_000, 700, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  llid0 = bm_dpi_onu_link_llid(0, 0);
  for (int n = 0; n < 256; n++) backlog_frames[n] = 30;
  start_backlog(4000);
  wait_cycles(6 * 15_625 * 5 / 4);

  // i_rst_n at a random point of a pass, which a read of DBA_STATUS just
  // before shows still running
  delay = rng.range(0, 280);
  tries = 0;
  do begin
    do apb.read(A_DBA_STATUS, status); while (status[DBA_STATUS_BUSY]);
    do apb.read(A_DBA_STATUS, status); while (!status[DBA_STATUS_BUSY]);
    wait_cycles(delay);
    apb.read(A_DBA_STATUS, status);
    if (!status[DBA_STATUS_BUSY]) delay = delay / 2;
    tries++;
  end while (!status[DBA_STATUS_BUSY] && tries < 10);
  check(status[DBA_STATUS_BUSY], "no pass seen running before i_rst_n");
  sync_losses_allowed++;
  sb.ds_cut_allowed = 1'b1;
  pma.mpcp_cut_allowed = 1'b1;
  rst_n <= 1'b0;
  wait_cycles(6);
  rst_n <= 1'b1;

  // Accesses from the first cycle after the reset, during the sweep
  apb.read_status(A_DBA_STATUS, value, error);
  check(!error && value == 0, $sformatf("DBA_STATUS in the first cycle after i_rst_n: 0x%08h, error %0b", value, error));
  apb.read_status(A_DBA_PASSES, value, error);
  check(!error && value == 0, $sformatf("DBA_PASSES during the sweep: %0d, error %0b", value, error));
  apb.read_status(A_LLID_CFG + 16'(4 * llid0), value, error);
  check(error, "LLID_CFG read during the sweep completed without PSLVERR");
  wait_sweep();
  release_cycle = cycle;
  sb.ds_flush();
  apb.read(A_DBA_CYCLE, value);
  check(value == DBA_CYCLE_RESET, $sformatf("DBA_CYCLE %0d after i_rst_n", value));
  apb.read(A_DBA_POLL, value);
  check(value == DBA_POLL_RESET, $sformatf("DBA_POLL %0d after i_rst_n", value));
  apb.read(A_LLID_CFG + 16'(4 * llid0), value);
  check(value == 0, $sformatf("LLID_CFG[%0d] = 0x%08h after i_rst_n", llid0, value));
  wait_cycles(1000);
  apb.read(A_DBA_PASSES, value);
  check(value >= 1, "no pass after the sweep");

  // Configuration again, then the ONUs time out and register anew
  dba_cycle = DBA_CYCLE_RESET;
  cfg_onu_timeout = timeout;
  configure_timing();
  write_llid_cfg_all(llid_cfg(1'b1, 500, 32767));
  set_dba(15_625, DBA_POLL_RESET);
  apb.write(A_CTRL, 32'h1);
  wait_cycles(40_000);
  pma.mpcp_cut_allowed = 1'b0;
  sb.ds_cut_allowed = 1'b0;
  lost = sb.us_settle();
  sb.us_skipped = 0;
  read_counters(first_counts);
  unexpected = first_counts[EV_BURST_UNEXPECTED];
  if (lost > 0)
    check(unexpected > 0, $sformatf("%0d frames of bursts granted before the reset lost with no unexpected burst",
                                    lost));
  // The ONUs keep their LLIDs until their own timeout
  for (int k = 0; k < 4; k++) begin
    tries = 0;
    while (bm_dpi_onu_count(k, ONU_TIMEOUT) == 0 && tries < 300) begin
      wait_cycles(1000);
      tries++;
    end
    check(bm_dpi_onu_count(k, ONU_TIMEOUT) == 1, $sformatf("ONU %0d did not time out after i_rst_n", k));
  end
  wait_both_registered(1, 800_000, done);
  check(done, "ONUs did not register again after i_rst_n");
  apb.write(A_CTRL, 32'h0);
  wait_cycles(10 * 15_625 * 5 / 4);

  // The first grant to each LLID after the reset is its REGISTER_ACK grant
  after_ack = 0;
  for (int llid = 0; llid < 256; llid++) begin
    bit first = 1'b1;
    for (int i = 0; i < pma.grant_log[llid].size(); i++)
      if (pma.grant_log[llid][i].gate_cycle > release_cycle) begin
        if (first) check(pma.grant_log[llid][i].ack, $sformatf("LLID %0d granted before its REGISTER_ACK grant", llid));
        else after_ack++;
        first = 1'b0;
      end
  end
  check(after_ack >= 4 * 5, $sformatf("%0d allocator grants in ten passes after registering again", after_ack));

  stop_backlog();
  wait_upstream(600_000, done);
  check(done, "upstream traffic did not resume after i_rst_n");
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost after the reset", sb.us_skipped));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered after registering again", delta[EV_DEREG]));
  check_ownership(1);
  check_clean(delta);
  $display("RESULT: dba_rst reset_delay_after_busy_cycles=%0d frames_lost_in_reset=%0d unexpected_bursts=%0d mpcp_cut=%0d grants_after=%0d",
           delay, lost, unexpected, pma.mpcp_cut, after_ack);
endtask

// DISPATCH

task automatic run_test_dba(string name, output bit found);
  found = 1'b1;
  case (name)
    "dba_efficiency": test_dba_efficiency();
    "dba_exact_fit": test_dba_exact_fit();
    "dba_rates": test_dba_rates();
    "dba_many_llids": test_dba_many_llids();
    "dba_host_mix": test_dba_host_mix();
    "dba_polling": test_dba_polling();
    "dba_time_wrap": test_dba_time_wrap();
    "dba_rst": test_dba_rst();
    default: found = 1'b0;
  endcase
endtask
