// TESTS OF THE 1.25 GB/S UPSTREAM PATH
//
// Bench interface for 1G tests, in bat_tb and its PMA model:
//   pma.add_onu_1g(distance_m, links, laser_on, laser_off, sync_time, timeout,
//                  disc_permille [, fec_capable]) adds a 1G ONU and returns its
//                  index. fec_capable sends its REGISTER_REQ as an FEC frame.
//   cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g are written by
//   configure_timing(). cfg_disc_rate and cfg_fec_1g go into CTRL through
//   ctrl_value(disc_en).
//   bring_up_1g(count, links, min_m, max_m, permille, limit_cycles, done
//               [, fec_capable]) and bring_up_mixed(count_10g, count_1g, links,
//   min_m, max_m, permille, limit_cycles, done) register ONUs as bring_up()
//   does, with 1G or both kinds of discovery window.
//   host_grant_tq(llid, bytes) sizes a host grant at the LLID's own rate.
//   pma.fault_1g_plan[llid] and pma.fault_1g_kinds with pma.fault_1g_permille
//   damage 1G bursts (F1G_* in bat_tb_pkg), and pma.expect_* hold what the
//   port counters must count for them. pma.error_1g_plan[llid] puts a /V/
//   into the first client frame of the LLID's next FEC bursts.
// A file of control-plane tests defines BAT_TB_1G_CTRL and a task
// run_test_1g_ctrl(string name, output bit found).

// COMMON STEPS

typedef longint unsigned counters_1g_t[5];

task automatic read_counters_1g(output counters_1g_t counts);
  logic [31:0] value;
  for (int n = 0; n < 5; n++) begin
    apb.read(A_US1G_CODE_ERR + 16'(4 * n), value);
    counts[n] = value;
  end
endtask

function automatic string counters_1g_text(counters_1g_t counts);
  return $sformatf("US1G_CODE_ERR=%0d FEC1G_CW_CORR=%0d FEC1G_SYMBOLS=%0d FEC1G_CW_FAIL=%0d US1G_BUF_DROP=%0d",
                   counts[0], counts[1], counts[2], counts[3], counts[4]);
endfunction

// Reset, the discovery hold shortened as start_up does, and 1G discovery on
task automatic start_up_1g(int onu_timeout);
  cfg_disc_rate = DISC_RATE_1G;
  start_up(onu_timeout);
endtask

// Random upstream frames on every registered 1G link of the model
task automatic queue_upstream_1g(int per_link, int min_len = 60, int max_len = 1996);
  for (int k = 0; k < pma.onus; k++)
    if (bm_dpi_onu_rate_1g(k))
      for (int l = 0; l < 2; l++)
        if (bm_dpi_onu_link_state(k, l) == 2)
          for (int i = 0; i < per_link; i++) void'(bm_dpi_onu_enqueue(k, l, random_frame(min_len, max_len)));
endtask

// Checks a registered 1G link's LLID_STATE and the ONU's FEC against fec
task automatic check_llid_1g(int onu, int link, bit fec);
  logic [31:0] value;
  int llid = bm_dpi_onu_link_llid(onu, link);
  if (llid < 0) begin
    check(1'b0, $sformatf("1G ONU %0d link %0d holds no LLID", onu, link));
    return;
  end
  apb.read(A_LLID_STATE + 16'(4 * llid), value);
  check(value[1:0] == LLID_REGISTERED && value[LLID_STATE_1G] && value[LLID_STATE_FEC] == fec,
        $sformatf("LLID_STATE[%0d] = 0x%0h, expected REGISTERED, 1G and FEC %0b", llid, value, fec));
  check(bm_dpi_onu_link_fec(onu, link) == int'(fec),
        $sformatf("ONU %0d link %0d was told FEC %0d, expected %0b", onu, link, bm_dpi_onu_link_fec(onu, link), fec));
endtask

// The 1G faults counted on the port exactly as the fiber model made them
task automatic check_fault_counts(counters_t delta, counters_1g_t delta_1g);
  int events[7] = '{EV_US_CODE_DROP, EV_US_CRC8_DROP, EV_US_FCS_DROP, EV_US_FEC_MARKED, EV_BURST_UNEXPECTED,
                    EV_BURST_MISSED, EV_BURST_CUT};
  foreach (events[i])
    check(delta[events[i]] == pma.expect_count[events[i]],
          $sformatf("port counter %0d counted %0d, the faults made %0d", events[i], delta[events[i]],
                    pma.expect_count[events[i]]));
  check(delta_1g[0] == pma.expect_code_err,
        $sformatf("US1G_CODE_ERR %0d, the faults made %0d", delta_1g[0], pma.expect_code_err));
  check(delta_1g[1] == pma.expect_cw_corr,
        $sformatf("FEC1G_CW_CORR %0d, the faults made %0d", delta_1g[1], pma.expect_cw_corr));
  check(delta_1g[2] == pma.expect_symbols,
        $sformatf("FEC1G_SYMBOLS %0d, the faults made %0d", delta_1g[2], pma.expect_symbols));
  check(delta_1g[3] == pma.expect_cw_fail,
        $sformatf("FEC1G_CW_FAIL %0d, the faults made %0d", delta_1g[3], pma.expect_cw_fail));
  check(delta_1g[4] == 0, $sformatf("US1G_BUF_DROP %0d", delta_1g[4]));
endtask

function automatic void delta_1g_of(counters_1g_t last_counts, counters_1g_t first_counts,
                                    output counters_1g_t delta);
  for (int n = 0; n < 5; n++) delta[n] = last_counts[n] - first_counts[n];
endfunction

// Traffic on the registered 1G links until the queues and the scoreboard are
// empty, then the counters against the scoreboard
task automatic run_traffic_1g(int per_link, int min_len, int max_len, int down_frames, int limit_cycles,
                              output counters_t delta, output counters_1g_t delta_1g);
  bit done;
  counters_t first_counts, last_counts;
  counters_1g_t first_1g, last_1g;
  int llids[$];
  read_counters(first_counts);
  read_counters_1g(first_1g);
  void'(registered_llids(llids));
  queue_upstream_1g(per_link, min_len, max_len);
  for (int i = 0; i < down_frames; i++) src.send(random_frame(), llids[rng.range(0, llids.size() - 1)], 1'b0);
  wait_upstream(limit_cycles, done);
  check(done, $sformatf("1G upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  drain(100_000);
  wait_cycles(5000);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);
  print_counters("counters", delta);
  $display("1G counters: %s", counters_1g_text(delta_1g));
endtask

// (a) REGISTRATION, M3

// One 1G ONU registers with FEC off and one with FEC on, each in one discovery
// window, at the reset overheads or, with +overheads=max, at the largest ones
task automatic test_1g_register();
  bit done, max_overheads;
  logic [31:0] value, ack_len, disc_len;
  counters_t counts;
  real rtt_worst, clock_worst, clock_spread;
  int onu, want;
  set_limit(3_000_000);
  max_overheads = $test$plusargs("overheads=max");
  cfg_disc_period = 40_000;

  // Reset values of the 1G registers
  reset_all();
  apb.read(A_LASER_ON_1G, value);
  check(value == 32, $sformatf("LASER_ON_1G resets to %0d, expected 32", value));
  apb.read(A_LASER_OFF_1G, value);
  check(value == 32, $sformatf("LASER_OFF_1G resets to %0d, expected 32", value));
  apb.read(A_SYNC_TIME_1G, value);
  check(value == 54, $sformatf("SYNC_TIME_1G resets to %0d, expected 54", value));
  apb.read(A_CTRL, value);
  check(value[3:1] == 3'd0, $sformatf("CTRL DISC_RATE and FEC_1G reset to 0x%0h", value[3:1]));

  if (max_overheads) begin
    cfg_laser_on_1g = 16_383;
    cfg_sync_time_1g = 16_383;
    cfg_laser_off_1g = 200;
    cfg_disc_period = 200_000;
  end
  pma.log_grants = 1'b1;
  cfg_disc_rate = DISC_RATE_1G;
  start_after_reset(max_overheads ? 600_000 : 100_000);
  apb.read(A_LASER_ON_1G, value);
  check(value == cfg_laser_on_1g, $sformatf("LASER_ON_1G reads %0d after writing %0d", value, cfg_laser_on_1g));
  apb.read(A_SYNC_TIME_1G, value);
  check(value == cfg_sync_time_1g, $sformatf("SYNC_TIME_1G reads %0d after writing %0d", value, cfg_sync_time_1g));
  apb.read(A_ACK_LEN, ack_len);
  apb.read(A_DISC_LEN, disc_len);
  poll_on = 1'b1;

  for (int pass = 0; pass < 2; pass++) begin
    cfg_fec_1g = pass == 1;
    onu = pma.add_onu_1g(pass ? 17_000 : 3000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g,
                         cfg_onu_timeout, 1000, pass == 1);
    apb.write(A_CTRL, ctrl_value(1'b1));
    wait_both_registered(1, max_overheads ? 1_500_000 : 600_000, done);
    if (!done && bm_dpi_onu_link_llid(onu, 0) >= 0) begin
      apb.read(A_LLID_STATE + 16'(4 * bm_dpi_onu_link_llid(onu, 0)), value);
      $display("1G ONU %0d holds LLID %0d, whose LLID_STATE reads 0x%0h", onu, bm_dpi_onu_link_llid(onu, 0), value);
      apb.read(A_RTT + 16'(4 * bm_dpi_onu_link_llid(onu, 0)), value);
      $display("its RTT reads %0d TQ, the fiber gives %0.2f TQ plus Lds", value[15:0], pma.fiber_rtt_tq(onu));
    end
    check(done, $sformatf("1G ONU %0d (FEC %0b) not registered", onu, cfg_fec_1g));
    apb.write(A_CTRL, ctrl_value(1'b0));
    check(bm_dpi_onu_count(onu, ONU_DISC_SENT) == 1,
          $sformatf("1G ONU %0d sent %0d REGISTER_REQs, expected registration in one discovery window", onu,
                    bm_dpi_onu_count(onu, ONU_DISC_SENT)));
    if (done) check_llid_1g(onu, 0, cfg_fec_1g);
  end
  wait_cycles(20_000);

  // Discovery GATEs of 1G windows and the REGISTER_ACK grants, by the grant arithmetic
  want = cfg_laser_on_1g + cfg_sync_time_1g + 51;
  if (int'(disc_len[15:0]) > want) want = disc_len[15:0];
  foreach (pma.disc_log[i]) begin
    check(pma.disc_log[i].len == want, $sformatf("1G discovery grant of %0d TQ, expected %0d", pma.disc_log[i].len, want));
    check(pma.disc_log[i].flags[4], $sformatf("discovery GATE flags 0x%02h without the 1G bit", pma.disc_log[i].flags));
    check(pma.disc_log[i].sync_time == cfg_sync_time_1g,
          $sformatf("1G discovery GATE sync time %0d, expected %0d", pma.disc_log[i].sync_time, cfg_sync_time_1g));
  end
  for (int k = 0; k < pma.onus; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0);
    if (llid < 0) continue;
    want = cfg_laser_on_1g + cfg_sync_time_1g + (bm_dpi_onu_link_fec(k, 0) ? R1_FEC : R1_PLAIN);
    if (int'(ack_len[15:0]) > want) want = ack_len[15:0];
    for (int g = 0; g < pma.grant_log[llid].size(); g++)
      if (pma.grant_log[llid][g].ack)
        check(pma.grant_log[llid][g].len == want,
              $sformatf("REGISTER_ACK grant of LLID %0d: %0d TQ, expected %0d", llid, pma.grant_log[llid][g].len, want));
  end

  read_counters(counts);
  print_counters("counters", counts);
  check(counts[EV_REG_DONE] == 2, $sformatf("REG_DONE %0d for two 1G ONUs", counts[EV_REG_DONE]));
  check(counts[EV_DEREG] == 0, $sformatf("DEREG %0d", counts[EV_DEREG]));
  check(counts[EV_COLLISION] == 0, $sformatf("COLLISION %0d", counts[EV_COLLISION]));
  check_ownership(1);
  check_rtt(1, rtt_worst);
  check_onu_clocks(1'b0, clock_worst, clock_spread);
  check_clean(counts);
  poll_on = 1'b0;
  $display("RESULT: 1g_register overheads=%s rtt_worst_error_tq=%0.3f bursts_1g=%0d", max_overheads ? "max" : "reset",
           rtt_worst, pma.bursts_1g);
endtask

// (b) TRAFFIC BOTH WAYS

task automatic test_1g_traffic();
  bit done;
  counters_t delta;
  counters_1g_t delta_1g;
  set_limit(4_000_000);
  cfg_disc_period = 30_000;
  start_up_1g(400_000);
  poll_on = 1'b1;
  src.gap_max = 8;
  src.gap_permille = 200;
  bring_up_1g(2, 2, 500, 19_500, 700, 1_200_000, done);
  // A third ONU registers with FEC
  cfg_fec_1g = 1'b1;
  bring_up_1g(1, 2, 9000, 9000, 1000, 800_000, done);
  apb.write(A_CTRL, 32'h0);
  for (int k = 0; k < pma.onus; k++) for (int l = 0; l < 2; l++) check_llid_1g(k, l, k == 2);

  run_traffic_1g(15, 60, 1996, 200, 1_500_000, delta, delta_1g);
  poll_on = 1'b0;
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(sb.us_matched > 0 && delta[EV_US_FRAME] == sb.us_matched,
        $sformatf("US_FRAME %0d, %0d delivered", delta[EV_US_FRAME], sb.us_matched));
  check(sb.ds_outstanding() == 0 && sb.ds_matched > 0, "downstream frames outstanding");
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check(pma.rate_1g_cycles > 0, "the receiver was never set to 1.25 Gb/s");
  check_fault_counts(delta, delta_1g);
  check_ownership(2);
  check_clean(delta);
  $display("RESULT: 1g_traffic us_frames=%0d ds_frames=%0d bursts_1g=%0d", sb.us_matched, sb.ds_matched,
           pma.bursts_1g);
endtask

// (c) RANGING, 0 TO 20 KM WITH SUB-UI OFFSETS

task automatic test_1g_ranging();
  bit done;
  counters_t counts;
  real rtt_worst, clock_worst, clock_spread;
  set_limit(3_000_000);
  cfg_disc_period = 20_000;
  start_up_1g(200_000);
  poll_on = 1'b1;
  // Nine ONUs from 0 to 20 km, whose round trips fall on each line bit of
  // one UI (a UI is 8.25 line bits)
  for (int k = 0; k < 9; k++) begin
    int distance = 20_000 * k / 8;
    longint one_way = longint'(distance) * 165 * 3125 / 10000 / 33 * 33;
    int onu = pma.add_onu_1g(distance, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 600);
    pma.set_fiber(onu, one_way, one_way + k);
  end
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait_both_registered(1, 2_000_000, done);
  check(done, "1G ONUs from 0 to 20 km not registered");
  apb.write(A_CTRL, 32'h0);
  wait_cycles(20_000);
  // Every burst launched has arrived before the RTT registers are read
  poll_on = 1'b0;
  wait_cycles(20_000);
  read_counters(counts);
  print_counters("counters", counts);
  check_ownership(1);
  check_rtt(1, rtt_worst);
  check_onu_clocks(1'b0, clock_worst, clock_spread);
  for (int k = 0; k < pma.onus; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0);
    logic [31:0] rtt;
    if (llid < 0) continue;
    apb.read(A_RTT + 16'(4 * llid), rtt);
    check(int'(rtt[15:0]) == pma.measured_rtt[llid],
          $sformatf("LLID %0d: RTT %0d TQ, the arrival of its last REPORT's start gives %0d", llid, rtt[15:0],
                    pma.measured_rtt[llid]));
  end
  check_clean(counts);
  $display("RESULT: 1g_ranging rtt_worst_error_tq=%0.3f rtt_mean_error_tq=%0.3f", rtt_worst, rtt_mean_error);
endtask

// (d) 10G AND 1G WINDOWS AT THE LEAST GAP

// Line bytes or REPORT units that a queue of frames asks for at the LLID's rate
function automatic int queued_units(int llid, int ids[$]);
  int total = 0;
  foreach (ids[i])
    total += llid_1g[llid] ? bm_dpi_line1g_groups(bm_dpi_frame_len(ids[i]) + 4, llid_fec[llid])
                           : bm_dpi_frame_len(ids[i]) + 24;
  return total;
endfunction

task automatic test_1g_alternate();
  bit done;
  counters_t first_counts, last_counts, delta;
  logic [31:0] win_tol, lead;
  placed_window_t list[$];
  int llid_10g, llid_1g_link, gap_10g, gap_1g, rounds;
  int ids[$], llids[$], marks[256];
  logic [31:0] rtt;
  int exact[2], pairs[2];
  set_limit(3_000_000);
  cfg_disc_period = 30_000;
  // Gaps of their own after each rate
  cfg_laser_off = 32;
  cfg_laser_off_1g = 60;
  start_up(300_000);
  poll_on = 1'b1;
  // Both ONUs at one distance, so that the second window of each pair is
  // placed by the gap and not by its own RTT
  bring_up_mixed(1, 1, 1, 8000, 8000, 1000, 1_200_000, done);
  apb.write(A_CTRL, 32'h0);
  llid_10g = bm_dpi_onu_link_llid(0, 0);
  llid_1g_link = bm_dpi_onu_link_llid(1, 0);
  check(llid_10g >= 0 && llid_1g_link >= 0 && llid_1g[llid_1g_link] && !llid_1g[llid_10g], "ONUs of both rates registered");
  if (llid_10g < 0 || llid_1g_link < 0) return;

  apb.read(A_WIN_TOL, win_tol);
  apb.read(A_RX_RESET_LEAD, lead);
  if (int'(lead) < int'(win_tol) + 7) lead = win_tol + 7;
  gap_10g = cfg_laser_off + cfg_guard;
  if (gap_10g < 2 * int'(win_tol)) gap_10g = 2 * win_tol;
  if (gap_10g < int'(lead + win_tol) + 7) gap_10g = lead + win_tol + 7;
  gap_1g = cfg_laser_off_1g + cfg_guard;
  if (gap_1g < 2 * int'(win_tol)) gap_1g = 2 * win_tol;
  if (gap_1g < int'(lead + win_tol) + 7) gap_1g = lead + win_tol + 7;

  // Pairs of host grants written back to back, in both orders
  poll_on = 1'b0;
  wait_cycles(20_000);
  pma.log_grants = 1'b1;
  read_counters(first_counts);
  rounds = 12;
  for (int round = 0; round < rounds; round++) begin
    int first = round % 2 ? llid_1g_link : llid_10g;
    int second = round % 2 ? llid_10g : llid_1g_link;
    int onu_first = round % 2, onu_second = 1 - round % 2;
    int ids_first[$], ids_second[$];
    repeat (rng.range(1, 3)) begin
      ids_first.push_back(random_frame());
      void'(bm_dpi_onu_enqueue(onu_first, 0, ids_first[$]));
    end
    repeat (rng.range(1, 3)) begin
      ids_second.push_back(random_frame());
      void'(bm_dpi_onu_enqueue(onu_second, 0, ids_second[$]));
    end
    host_grant(first, host_grant_tq(first, queued_units(first, ids_first)));
    host_grant(second, host_grant_tq(second, queued_units(second, ids_second)));
    wait_cycles(12_000);
  end
  wait_upstream(200_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  wait_cycles(5000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);

  llids.push_back(llid_10g);
  llids.push_back(llid_1g_link);
  foreach (llids[i]) begin
    apb.read(A_RTT + 16'(4 * llids[i]), rtt);
    pma.olt_rtt[llids[i]] = rtt[15:0];
  end
  placed_windows(llids, marks, list);
  for (int i = 1; i < list.size(); i++) begin
    bit after_1g = llid_1g[list[i-1].llid];
    longint gap = list[i].arrival - list[i-1].arrival - list[i-1].length;
    int want = after_1g ? gap_1g : gap_10g;
    if (llid_1g[list[i].llid] == after_1g) continue;
    pairs[after_1g]++;
    check(gap >= want, $sformatf("%s window at %0d follows the previous one's end by %0d TQ, gap %0d",
                                 after_1g ? "10G" : "1G", list[i].arrival, gap, want));
    if (gap == want) exact[after_1g]++;
  end
  check(pairs[0] >= rounds / 2 && pairs[1] >= rounds / 2,
        $sformatf("%0d 10G-then-1G and %0d 1G-then-10G pairs of windows", pairs[0], pairs[1]));
  check(exact[0] > 0 && exact[1] > 0,
        $sformatf("no pair at the least gap: %0d 10G-then-1G and %0d 1G-then-10G exactly at it", exact[0], exact[1]));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(delta[EV_US_FRAME] == sb.us_matched, $sformatf("US_FRAME %0d, %0d delivered", delta[EV_US_FRAME], sb.us_matched));
  check(delta[EV_BURST_OK] == 2 * rounds, $sformatf("BURST_OK %0d for %0d windows", delta[EV_BURST_OK], 2 * rounds));
  check(pma.rate_1g_cycles > 0, "the receiver was never set to 1.25 Gb/s");
  check_clean(delta);
  $display("RESULT: 1g_alternate gap_10g=%0d gap_1g=%0d exact_10g_1g=%0d exact_1g_10g=%0d", gap_10g, gap_1g, exact[0],
           exact[1]);
endtask

// (e) WINDOW CONTEXT THROUGH THE STORE-AND-FORWARD PATH, M2

// A 2,000-byte FEC frame and its REPORT end each window of one LLID. A 1G
// discovery window follows it at the least gap while the frame is still in
// the 1G path, and a REPORT-only window of another LLID comes after that.
task automatic test_1g_context();
  bit done;
  counters_t first_counts, last_counts, delta;
  real rtt_worst;
  logic [31:0] value;
  int llid_a, llid_b, rounds, rtt_a, first_disc, behind, windows_a;
  longint phase;
  set_limit(3_000_000);
  // Above the least period of 12,748 TQ, with room for the host windows
  cfg_disc_period = 20_000;
  pma.log_grants = 1'b1;
  start_up_1g(300_000);
  poll_on = 1'b1;
  cfg_fec_1g = 1'b1;
  bring_up_1g(2, 1, 2000, 14_000, 1000, 1_000_000, done);
  llid_a = bm_dpi_onu_link_llid(0, 0);
  llid_b = bm_dpi_onu_link_llid(1, 0);
  if (llid_a < 0 || llid_b < 0) return;
  poll_on = 1'b0;
  wait (!poll_busy);
  wait_cycles(20_000);
  read_counters(first_counts);
  apb.read(A_RTT + 16'(4 * llid_a), value);
  rtt_a = value[15:0];

  // A third ONU joins in the 1G discovery windows meanwhile
  void'(pma.add_onu_1g(9000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000));
  apb.write(A_CTRL, ctrl_value(1'b1));

  // Phase of the discovery requests. With nothing else in the schedule the
  // GATE leaves about 200 TQ after its request, and requests follow every
  // DISC_PERIOD from there.
  first_disc = pma.disc_log.size();
  wait (pma.disc_log.size() > first_disc);
  phase = cycle - 250;
  first_disc = pma.disc_log.size();
  pma.grant_log[llid_a].delete();

  // Each window of A is requested about 800 TQ ahead of a discovery request,
  // so that the discovery window is placed right behind it
  rounds = 12;
  for (int round = 0; round < rounds; round++) begin
    int ids[$];
    longint request = phase + longint'(round + 1) * cfg_disc_period * 5 / 4;
    ids.push_back(random_frame(1996, 1996));
    if (request - 1000 > cycle) wait_cycles(int'(request - 1000 - cycle));
    void'(bm_dpi_onu_enqueue(0, 0, ids[0]));
    host_grant(llid_a, host_grant_tq(llid_a, queued_units(llid_a, ids)));
    wait_cycles(3000);
    host_grant(llid_b, host_grant_tq(llid_b, 0));
  end
  windows_a = pma.grant_log[llid_a].size();
  poll_on = 1'b1;
  wait_upstream(300_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  wait_registered(1, 300_000, done);
  check(done, "the third 1G ONU did not register during the traffic");
  apb.write(A_CTRL, ctrl_value(1'b0));
  wait_cycles(20_000);
  poll_on = 1'b0;
  wait_cycles(5000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);

  // Discovery windows against the windows of A, at the OLT
  behind = 0;
  for (int g = 0; g < windows_a; g++) begin
    int unsigned close = pma.grant_log[llid_a][g].start + 32'(rtt_a) + 32'(pma.grant_log[llid_a][g].len);
    for (int d = first_disc; d < pma.disc_log.size(); d++) begin
      int gap = int'($signed(pma.disc_log[d].start - close));
      if (gap < -pma.grant_log[llid_a][g].len || gap > 4000) continue;
      check(gap >= gap_after(1'b1), $sformatf("a discovery window starts %0d TQ after a 1G window, less than G1 %0d",
                                              gap, gap_after(1'b1)));
      behind += gap == gap_after(1'b1);
    end
  end
  check(windows_a == rounds, $sformatf("%0d windows of LLID %0d logged for %0d host grants", windows_a, llid_a, rounds));
  check(behind >= rounds - 2, $sformatf("only %0d of %0d discovery windows right behind a 2,000-byte FEC frame",
                                        behind, rounds));

  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(delta[EV_US_FRAME] == sb.us_matched, $sformatf("US_FRAME %0d, %0d delivered", delta[EV_US_FRAME], sb.us_matched));
  check(delta[EV_US_LLID_DROP] == 0 && delta[EV_US_MPCP_DROP] == 0,
        $sformatf("US_LLID_DROP %0d, US_MPCP_DROP %0d", delta[EV_US_LLID_DROP], delta[EV_US_MPCP_DROP]));
  check(delta[EV_BURST_MISSED] == 0, $sformatf("BURST_MISSED %0d", delta[EV_BURST_MISSED]));
  check(delta[EV_DEREG] == 0, $sformatf("DEREG %0d", delta[EV_DEREG]));
  check_ownership(1);
  check_rtt(1, rtt_worst);
  check_clean(delta);
  $display("RESULT: 1g_context rounds=%0d disc_behind=%0d us_frames=%0d rtt_worst_error_tq=%0.3f max_delay_cycles=%0d",
           rounds, behind, sb.us_matched, rtt_worst, sb.us_delay_max);
endtask

// (f) FEC AT THE FULL LINE RATE, M1

// Two grants of 65,535 TQ back to back, about 2.1 ms, filled with FEC frames
// of the given mix
task automatic fec_full_rate(bit mix);
  bit done;
  counters_t first_counts, last_counts, delta;
  counters_1g_t first_1g, last_1g, delta_1g;
  int llid, queued, grants;
  set_limit(4_000_000);
  cfg_disc_period = 30_000;
  start_up_1g(2_000_000);
  poll_on = 1'b1;
  cfg_fec_1g = 1'b1;
  bring_up_1g(1, 1, 5000, 5000, 1000, 600_000, done);
  apb.write(A_CTRL, 32'h0);
  llid = bm_dpi_onu_link_llid(0, 0);
  if (llid < 0) return;
  poll_on = 1'b0;
  wait_cycles(20_000);
  sb.marked_checked = 1'b1;
  read_counters(first_counts);
  read_counters_1g(first_1g);

  queued = 0;
  while (queued < 2560) begin
    if (mix && queued % 40 == 0) void'(bm_dpi_onu_enqueue(0, 0, random_frame(1996, 1996)));
    else void'(bm_dpi_onu_enqueue(0, 0, random_frame(60, 60)));
    queued++;
  end
  grants = 0;
  while (onu_queued() > 0 && grants < 6) begin
    host_grant(llid, 65_535, 1'b0);
    host_grant(llid, 65_535);
    grants += 2;
    wait (bm_dpi_onu_link_queue(0, 0) == 0 || cycle - poll_issued[llid] > 180_000);
    poll_issued[llid] = cycle;
  end
  poll_on = 1'b1;
  wait_upstream(600_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  poll_on = 1'b0;
  wait_cycles(10_000);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);
  print_counters("counters", delta);
  $display("1G counters: %s", counters_1g_text(delta_1g));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(sb.us_matched >= queued, $sformatf("%0d frames delivered of %0d", sb.us_matched, queued));
  check(delta[EV_US_FRAME] == sb.us_matched, $sformatf("US_FRAME %0d, %0d delivered", delta[EV_US_FRAME], sb.us_matched));
  check(delta[EV_BURST_CUT] == 0 && delta[EV_BURST_MISSED] == 0,
        $sformatf("BURST_CUT %0d, BURST_MISSED %0d", delta[EV_BURST_CUT], delta[EV_BURST_MISSED]));
  check_fault_counts(delta, delta_1g);
  // The outcome is known 1,100 cycles after the last code-group, and the
  // client then takes a 2,000-byte frame in 125 beats
  check(sb.us_delay_max <= 1100 + 130, $sformatf("a 1G frame reached the client %0d cycles after its last code-group",
                                                 sb.us_delay_max));
  check_clean(delta);
  $display("RESULT: 1g_fec_%s frames=%0d grants=%0d max_delay_cycles=%0d", mix ? "mix" : "min", sb.us_matched, grants,
           sb.us_delay_max);
endtask

// (g) LINE ERRORS, M6

// Frame faults of every kind on a plain and an FEC link, each counted
// exactly, then FEC bursts at a bit error ratio of 10^-4 with every frame
// delivered
task automatic test_1g_line_errors();
  bit done;
  counters_t first_counts, last_counts, delta;
  counters_1g_t first_1g, last_1g, delta_1g;
  int plain_llid, fec_llid, flipped;
  logic [31:0] value;
  set_limit(4_000_000);
  cfg_disc_period = 30_000;
  start_up_1g(600_000);
  poll_on = 1'b1;
  bring_up_1g(1, 1, 3000, 3000, 1000, 600_000, done);
  cfg_fec_1g = 1'b1;
  bring_up_1g(1, 1, 11_000, 11_000, 1000, 600_000, done);
  apb.write(A_CTRL, 32'h0);
  plain_llid = bm_dpi_onu_link_llid(0, 0);
  fec_llid = bm_dpi_onu_link_llid(1, 0);
  if (plain_llid < 0 || fec_llid < 0) return;
  check_llid_1g(0, 0, 1'b0);
  check_llid_1g(1, 0, 1'b1);
  wait_cycles(20_000);
  sb.marked_checked = 1'b1;
  pma.clear_expect_1g();
  read_counters(first_counts);
  read_counters_1g(first_1g);

  for (int round = 0; round < 3; round++) begin
    for (int kind = F1G_VIOLATION; kind < F1G_KINDS; kind++) begin
      if (fits_kind(kind, 1'b0)) pma.fault_1g_plan[plain_llid].push_back(kind);
      if (fits_kind(kind, 1'b1)) pma.fault_1g_plan[fec_llid].push_back(kind);
    end
  end
  while (pma.fault_1g_plan[plain_llid].size() > 0 || pma.fault_1g_plan[fec_llid].size() > 0) begin
    queue_upstream_1g(4);
    wait_cycles(20_000);
    if (cycle > max_cycles - 1_500_000) break;
  end
  check(pma.fault_1g_plan[plain_llid].size() == 0 && pma.fault_1g_plan[fec_llid].size() == 0,
        "planned faults left unapplied");
  wait_upstream(400_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  wait_cycles(10_000);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);
  print_counters("fault counters", delta);
  $display("1G counters: %s", counters_1g_text(delta_1g));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check_fault_counts(delta, delta_1g);
  check(delta[EV_US_FRAME] == sb.us_matched, $sformatf("US_FRAME %0d, %0d delivered", delta[EV_US_FRAME], sb.us_matched));
  for (int kind = F1G_VIOLATION; kind < F1G_KINDS; kind++)
    check(pma.faults_1g_applied[kind] > 0, $sformatf("1G fault %0d never applied", kind));

  // Bit errors at 10^-4 in FEC bursts: every frame is delivered
  pma.bit_error_ratio = 1.0e-4;
  pma.bit_error_llid = fec_llid;
  read_counters(first_counts);
  read_counters_1g(first_1g);
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < 8; i++) void'(bm_dpi_onu_enqueue(1, 0, random_frame()));
    wait_cycles(20_000);
  end
  wait_upstream(400_000, done);
  check(done, $sformatf("FEC frames with bit errors not delivered: %0d queued at the ONUs, %0d in flight",
                        onu_queued(), sb.us_outstanding()));
  pma.bit_error_ratio = 0.0;
  wait_cycles(10_000);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);
  print_counters("bit error counters", delta);
  $display("1G counters: %s", counters_1g_text(delta_1g));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost at a bit error ratio of 10^-4", sb.us_skipped));
  check(pma.bit_errors_1g > 0 && delta_1g[1] > 0,
        $sformatf("%0d bit errors made, %0d codewords corrected", pma.bit_errors_1g, delta_1g[1]));
  check(delta_1g[3] == 0, $sformatf("FEC1G_CW_FAIL %0d at 10^-4", delta_1g[3]));

  // First starts just inside and just outside the tolerance, on the plain link.
  // Each planned burst gets its own host grant with nothing else of the LLID
  // in flight, and its offset is taken from the RTT read just before, because
  // every accepted REPORT moves the RTT that the next window is placed with.
  apb.read(A_WIN_TOL, value);
  pma.olt_win_tol = value;
  poll_llid[plain_llid] = 1'b0;
  wait (!poll_busy);
  wait_cycles(30_000);
  bm_dpi_onu_fire_early(0, 4000);
  pma.clear_expect_1g();
  read_counters(first_counts);
  read_counters_1g(first_1g);
  for (int i = 0; i < 4; i++) begin
    burst_plan_t plan = '{default: 0};
    bit late = i % 2, outside = i >= 2;
    longint distance = outside ? longint'(pma.olt_win_tol + 1) * TQ_LINE_BITS + 40
                               : longint'(pma.olt_win_tol) * TQ_LINE_BITS - 40;
    int ids[$];
    int rtt_before, discarded_before;
    longint landed;
    apb.read(A_RTT + 16'(4 * plain_llid), value);
    rtt_before = value[15:0];
    pma.olt_rtt[plain_llid] = rtt_before;
    plan.anchor = LAND_DELIMITER;
    plan.offset = late ? distance : -distance;
    pma.plans[plain_llid].push_back(plan);
    ids.push_back(random_frame());
    void'(bm_dpi_onu_enqueue(0, 0, ids[0]));
    landed = pma.llid_burst_cycle[plain_llid];
    discarded_before = pma.discarded_1g;
    host_grant(plain_llid, host_grant_tq(plain_llid, queued_units(plain_llid, ids)));
    for (int waited = 0; pma.llid_burst_cycle[plain_llid] == landed && waited < 200_000; waited += 100)
      wait_cycles(100);
    check(pma.plans[plain_llid].size() == 0, $sformatf("planned burst %0d of the tolerance never sent", i));
    // REPORT through the frame store and into the RTT RAM
    wait_cycles(5000);
    check(pma.discarded_1g - discarded_before == int'(outside),
          $sformatf("burst %0d TQ %s the window start was %s, expected %s", distance / TQ_LINE_BITS,
                    late ? "after" : "before", pma.discarded_1g > discarded_before ? "discarded" : "taken",
                    outside ? "discarded" : "taken"));
    apb.read(A_RTT + 16'(4 * plain_llid), value);
    if (outside)
      check(int'(value[15:0]) == rtt_before,
            $sformatf("RTT %0d after a discarded burst, %0d before it", value[15:0], rtt_before));
    else
      check(int'(value[15:0]) == pma.measured_rtt[plain_llid],
            $sformatf("RTT %0d after a burst inside the tolerance, its REPORT gives %0d", value[15:0],
                      pma.measured_rtt[plain_llid]));
  end
  poll_llid[plain_llid] = 1'b1;
  wait_upstream(300_000, done);
  wait_cycles(10_000);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);
  print_counters("tolerance counters", delta);
  check(pma.discarded_1g == 2, $sformatf("%0d planned bursts outside the tolerance, expected 2", pma.discarded_1g));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost around the tolerance", sb.us_skipped));
  check_fault_counts(delta, delta_1g);

  // Bursts that overrun their grant, whose last frame is cut at the limit
  pma.clear_expect_1g();
  read_counters(first_counts);
  read_counters_1g(first_1g);
  // The ONU sizes each burst for 600 TQ more than its grant, room for one
  // more frame of 1,000 bytes (510 TQ) but never two, so that every frame
  // starts inside the window. The other LLID gets no window meanwhile,
  // because these bursts run on into the gap.
  poll_llid[fec_llid] = 1'b0;
  apb.read(A_RTT + 16'(4 * plain_llid), value);
  pma.olt_rtt[plain_llid] = value[15:0];
  pma.cut_check[plain_llid] = 1'b1;
  bm_dpi_onu_overrun(0, 600);
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < 3; i++) void'(bm_dpi_onu_enqueue(0, 0, random_frame(996, 996)));
    wait_cycles(15_000);
  end
  bm_dpi_onu_overrun(0, 0);
  wait_upstream(300_000, done);
  pma.cut_check[plain_llid] = 1'b0;
  poll_llid[fec_llid] = 1'b1;
  wait_cycles(10_000);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);
  print_counters("cut counters", delta);
  check(pma.cut_bursts_1g > 0, "no burst ran past its limit");
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost around the limit", sb.us_skipped));
  check_fault_counts(delta, delta_1g);
  poll_on = 1'b0;
  $display("RESULT: 1g_line_errors faulted_frames=%0d bit_errors=%0d cut_bursts=%0d us_frames=%0d", pma.dropped_1g,
           pma.bit_errors_1g, pma.cut_bursts_1g, sb.us_matched);
endtask

function automatic bit fits_kind(int kind, bit fec);
  if (kind == F1G_SYMBOLS || kind == F1G_FAIL) return fec;
  if (kind == F1G_K28_5) return !fec;
  return 1'b1;
endfunction

// (h) DISCOVERY, M4

// One ONU in a 1G discovery window, two ONUs apart in one window, then two
// that overlap exactly and count one collision a window
task automatic test_1g_discovery();
  bit done;
  counters_t first_counts, last_counts, delta;
  int collided, windows_before, onu_a, onu_b;
  set_limit(4_000_000);
  cfg_disc_period = 30_000;
  cfg_disc_len = 100;
  start_up_1g(600_000);
  poll_on = 1'b1;
  read_counters(first_counts);
  bring_up_1g(1, 1, 6000, 6000, 1000, 600_000, done);
  // Two more at distances 3,000 TQ of round trip apart, so their bursts never meet
  bring_up_1g(2, 1, 2000, 14_000, 1000, 600_000, done);
  apb.write(A_CTRL, ctrl_value(1'b0));
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("apart", delta);
  check(pma.disc_collisions == 0, $sformatf("%0d discovery bursts overlapped", pma.disc_collisions));
  check(delta[EV_COLLISION] == 0, $sformatf("COLLISION %0d with no bursts overlapping", delta[EV_COLLISION]));
  check(delta[EV_BURST_UNEXPECTED] == 0, $sformatf("BURST_UNEXPECTED %0d", delta[EV_BURST_UNEXPECTED]));
  check(delta[EV_REG_DONE] == 3, $sformatf("REG_DONE %0d for three ONUs", delta[EV_REG_DONE]));
  for (int k = 0; k < 3; k++)
    check(bm_dpi_onu_count(k, ONU_DISC_SENT) == 1,
          $sformatf("ONU %0d sent %0d REGISTER_REQs, none of them should have collided", k,
                    bm_dpi_onu_count(k, ONU_DISC_SENT)));

  // Two ONUs on one fiber length that answer at the start of the window, with
  // their REGISTER_REQs as FEC frames, so that the discovery grant leaves no room
  onu_a = pma.add_onu_1g(8000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000, 1'b1);
  onu_b = pma.add_onu_1g(8000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000, 1'b1);
  pma.set_fiber(onu_b, pma.ds_delay[onu_a], pma.us_delay[onu_a]);
  first_counts = last_counts;
  windows_before = pma.gates_disc;
  collided = pma.disc_collisions;
  apb.write(A_CTRL, ctrl_value(1'b1));
  while (pma.gates_disc < windows_before + 3) wait_cycles(1000);
  apb.write(A_CTRL, ctrl_value(1'b0));
  wait_cycles(30_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("overlapping", delta);
  collided = pma.disc_collisions - collided;
  check(collided >= 2, $sformatf("only %0d windows with overlapping discovery bursts", collided));
  check(delta[EV_COLLISION] == collided, $sformatf("COLLISION %0d for %0d windows with overlapping bursts",
                                                   delta[EV_COLLISION], collided));
  check(delta[EV_REG_DONE] == 0, $sformatf("REG_DONE %0d from overlapping bursts", delta[EV_REG_DONE]));
  poll_on = 1'b0;
  $display("RESULT: 1g_discovery collided_windows=%0d", collided);
endtask

// (i) 10G CODING ERRORS THEN 1G ERRORS AT THE LEAST GAP, M8 AND M10

task automatic test_1g_switch_errors();
  bit done;
  counters_t first_counts, last_counts, delta;
  counters_1g_t first_1g, last_1g, delta_1g;
  int llid_10g, llid_1g_link, rounds;
  longint mib_first[2], mib_last[2];
  logic [31:0] value;
  int runts_10g;
  set_limit(3_000_000);
  // The per-link model takes each 10G frame's fate, runts included
  mib.enabled = 1'b1;
  reset_discard_link = 250;
  cfg_disc_period = 30_000;
  start_up(300_000);
  poll_on = 1'b1;
  bring_up_mixed(1, 1, 1, 4000, 9000, 1000, 1_200_000, done);
  apb.write(A_CTRL, 32'h0);
  llid_10g = bm_dpi_onu_link_llid(0, 0);
  llid_1g_link = bm_dpi_onu_link_llid(1, 0);
  if (llid_10g < 0 || llid_1g_link < 0) return;
  poll_on = 1'b0;
  wait_cycles(20_000);
  pma.clear_expect_1g();
  read_counters(first_counts);
  read_counters_1g(first_1g);
  for (int l = 0; l < 2; l++) begin
    apb.read(A_MIB + 16'(128 * (l ? llid_1g_link : llid_10g) + 4 * LINK_US_CODE_DROP), value);
    mib_first[l] = value;
  end

  // Each 10G burst is mostly frames under 64 bytes, each a coding drop, and
  // the 1G burst placed right after it has short frames, a frame with a code
  // violation and one with a K28.5 inside
  rounds = 6;
  runts_10g = 0;
  for (int round = 0; round < rounds; round++) begin
    int ids_10g[$], ids_1g[$];
    for (int i = 0; i < 12; i++) begin
      ids_10g.push_back(i % 3 == 2 ? random_frame(60, 200) : random_frame(40, 55));
      runts_10g += i % 3 != 2;
      void'(bm_dpi_onu_enqueue(0, 0, ids_10g[$]));
    end
    for (int i = 0; i < 6; i++) begin
      ids_1g.push_back(i % 2 ? random_frame(40, 55) : random_frame(60, 300));
      void'(bm_dpi_onu_enqueue(1, 0, ids_1g[$]));
    end
    pma.fault_1g_plan[llid_1g_link].push_back(F1G_VIOLATION);
    pma.fault_1g_plan[llid_1g_link].push_back(F1G_K28_5);
    host_grant(llid_10g, host_grant_tq(llid_10g, queued_units(llid_10g, ids_10g)));
    host_grant(llid_1g_link, host_grant_tq(llid_1g_link, queued_units(llid_1g_link, ids_1g)));
    wait_cycles(10_000);
  end
  poll_on = 1'b1;
  wait_upstream(300_000, done);
  poll_on = 1'b0;
  wait_cycles(10_000);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);
  print_counters("counters", delta);
  $display("1G counters: %s", counters_1g_text(delta_1g));
  for (int l = 0; l < 2; l++) begin
    apb.read(A_MIB + 16'(128 * (l ? llid_1g_link : llid_10g) + 4 * LINK_US_CODE_DROP), value);
    mib_last[l] = value;
  end
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  check(mib_last[0] - mib_first[0] == runts_10g,
        $sformatf("10G link US_CODE_DROP %0d, %0d frames under 64 bytes sent", mib_last[0] - mib_first[0], runts_10g));
  check(pma.dropped_1g >= 3 * rounds, $sformatf("%0d 1G frames dropped by the fiber model", pma.dropped_1g));
  // Every 1G drop is counted on the port and on its link
  check(mib_last[1] - mib_first[1] == pma.dropped_1g,
        $sformatf("1G link US_CODE_DROP %0d, %0d frames dropped by faults", mib_last[1] - mib_first[1], pma.dropped_1g));
  check(delta_1g[0] == pma.expect_code_err, $sformatf("US1G_CODE_ERR %0d, expected %0d", delta_1g[0],
                                                      pma.expect_code_err));
  check(delta[EV_US_CODE_DROP] >= pma.expect_count[bat_pkg::EV_US_CODE_DROP],
        $sformatf("US_CODE_DROP %0d, at least %0d from 1G", delta[EV_US_CODE_DROP],
                  pma.expect_count[bat_pkg::EV_US_CODE_DROP]));
  check(delta[EV_US_CODE_DROP] - (mib_last[1] - mib_first[1]) == mib_last[0] - mib_first[0],
        $sformatf("port US_CODE_DROP %0d is not the sum of its links (10G %0d, 1G %0d)", delta[EV_US_CODE_DROP],
                  mib_last[0] - mib_first[0], mib_last[1] - mib_first[1]));
  check(delta[EV_BURST_MISSED] == 0 && delta[EV_BURST_UNEXPECTED] == 0,
        $sformatf("BURST_MISSED %0d, BURST_UNEXPECTED %0d", delta[EV_BURST_MISSED], delta[EV_BURST_UNEXPECTED]));
  $display("RESULT: 1g_switch_errors rounds=%0d drops_10g=%0d drops_1g=%0d", rounds, mib_last[0] - mib_first[0],
           mib_last[1] - mib_first[1]);
endtask

// (j) UPSTREAM CLIENT BACKPRESSURE

task automatic test_1g_backpressure();
  bit done;
  counters_t first_counts, last_counts, delta;
  int settled;
  set_limit(3_000_000);
  cfg_disc_period = 30_000;
  start_up(300_000);
  poll_on = 1'b1;
  cfg_fec_1g = 1'b1;
  bring_up_mixed(1, 2, 1, 1000, 12_000, 1000, 1_200_000, done);
  apb.write(A_CTRL, 32'h0);
  read_counters(first_counts);
  sink.ready_permille = 250;
  fork
    begin
      for (int i = 0; i < 12; i++) begin
        sink.hold_low = 1'b1;
        wait_cycles(rng.range(2000, 8000));
        sink.hold_low = 1'b0;
        wait_cycles(rng.range(500, 3000));
      end
    end
    begin
      queue_upstream(40);
    end
  join
  wait_upstream(800_000, done);
  sink.ready_permille = 1000;
  sink.hold_low = 1'b0;
  wait_cycles(30_000);
  poll_on = 1'b0;
  wait_cycles(20_000);
  settled = sb.us_settle();
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_US_OVERFLOW_DROP] > 0, "backpressure dropped no frame");
  check(sb.us_skipped == delta[EV_US_OVERFLOW_DROP],
        $sformatf("%0d frames missing at the client, US_OVERFLOW_DROP %0d", sb.us_skipped, delta[EV_US_OVERFLOW_DROP]));
  check(delta[EV_US_FRAME] == sb.us_matched, $sformatf("US_FRAME %0d, %0d delivered", delta[EV_US_FRAME], sb.us_matched));
  check_clean(delta);
  $display("RESULT: 1g_backpressure sent=%0d delivered=%0d dropped=%0d", sb.us_sent, sb.us_matched,
           delta[EV_US_OVERFLOW_DROP]);
endtask

// (k) RESETS IN MID-1G-TRAFFIC

// i_presetn alone leaves 1G traffic unbroken. i_rst_n alone resets the 1G
// path, o_pma_rx_rate falls to 0 and no frame from before it leaves after the
// sweep; the ONUs then register again.
task automatic test_1g_resets();
  bit done, error;
  logic [31:0] value;
  counters_t first_counts, last_counts, delta;
  counters_1g_t counts_1g;
  int timeout, lost_in_reset, tries, matched_before;
  set_limit(4_000_000);
  cfg_disc_period = 30_000;
  timeout = 60_000;
  start_up_1g(timeout);
  poll_on = 1'b1;
  cfg_laser_on_1g = 40;  // not the reset value, so that a reset of the configuration shows
  configure_timing();
  bring_up_1g(2, 1, 1000, 15_000, 1000, 800_000, done);
  apb.write(A_CTRL, 32'h0);

  // i_presetn in mid-traffic, with an access in the first cycle after it
  read_counters(first_counts);
  matched_before = sb.us_matched;
  queue_upstream_1g(20);
  wait (pma_rx_rate === 1'b1);
  // No access of the bench may be in flight, because the reset would cut it
  poll_on = 1'b0;
  wait (!poll_busy);
  wait_cycles(rng.range(0, 300));
  presetn <= 1'b0;
  wait_cycles(3);
  presetn <= 1'b1;
  apb.read_status(A_LASER_ON_1G, value, error);
  check(!error && value == 40, $sformatf("LASER_ON_1G read in the first cycle after i_presetn: %0d, error %0b", value,
                                         error));
  poll_on = 1'b1;
  wait_upstream(400_000, done);
  check(done, $sformatf("1G upstream not delivered across i_presetn: %0d queued, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  wait_cycles(5000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  check(sb.us_skipped == 0 && delta[EV_US_FRAME] == sb.us_matched - matched_before,
        $sformatf("across i_presetn: %0d frames lost, US_FRAME %0d for %0d delivered", sb.us_skipped,
                  delta[EV_US_FRAME], sb.us_matched - matched_before));
  check(delta[EV_DEREG] == 0, "an LLID deregistered across i_presetn");

  // i_rst_n while 1G frames are on the line and in the path
  queue_upstream_1g(20);
  wait (pma_rx_rate === 1'b1);
  wait_cycles(rng.range(200, 600));
  poll_on = 1'b0;
  for (int i = 0; i < 256; i++) poll_llid[i] = 1'b0;
  sync_losses_allowed++;
  mib.clear();
  rst_n <= 1'b0;
  wait_cycles(4);
  rst_n <= 1'b1;
  apb.read_status(A_ID, value, error);
  check(!error && value == ID_VALUE, $sformatf("ID read in the first cycle after i_rst_n: 0x%08h, error %0b", value,
                                               error));
  check(pma_rx_rate === 1'b0, "o_pma_rx_rate not 0 after i_rst_n");
  wait_sweep();
  apb.read(A_LASER_ON_1G, value);
  check(value == 32, $sformatf("LASER_ON_1G %0d after i_rst_n, reset value 32", value));
  read_counters_1g(counts_1g);
  check(counts_1g[0] == 0 && counts_1g[1] == 0 && counts_1g[4] == 0, $sformatf("1G counters after i_rst_n: %s",
                                                                                counters_1g_text(counts_1g)));
  // Frames in the 1G path at the reset are lost without a count, and none
  // may leave after the sweep. Bursts granted before the reset still land and
  // are discarded as unexpected, so their frames are forgotten once more.
  pma.links_reset();
  lost_in_reset = sb.us_settle();
  sb.us_skipped = 0;
  sb.us_matched = 0;
  cfg_onu_timeout = timeout;
  configure_timing();
  wait_cycles(40_000);
  check(sb.us_matched == 0 && sb.us_failures == 0,
        $sformatf("%0d frames from before i_rst_n left after the sweep", sb.us_matched + sb.us_failures));
  lost_in_reset += sb.us_settle();
  sb.us_skipped = 0;

  // The ONUs time out and register again, and traffic resumes
  for (int k = 0; k < pma.onus; k++) begin
    tries = 0;
    while (bm_dpi_onu_count(k, ONU_TIMEOUT) == 0 && tries < 200) begin
      wait_cycles(1000);
      tries++;
    end
    check(bm_dpi_onu_count(k, ONU_TIMEOUT) == 1, $sformatf("ONU %0d did not time out after i_rst_n", k));
  end
  poll_on = 1'b1;
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait_both_registered(1, 900_000, done);
  check(done, "1G ONUs not registered again after i_rst_n");
  apb.write(A_CTRL, ctrl_value(1'b0));
  wait_cycles(5000);
  read_counters(first_counts);
  matched_before = sb.us_matched;
  queue_upstream_1g(10);
  wait_upstream(400_000, done);
  check(done, $sformatf("1G upstream not delivered after i_rst_n: %0d queued, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  wait_cycles(5000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("after i_rst_n", delta);
  check(sb.us_skipped == 0 && delta[EV_US_FRAME] == sb.us_matched - matched_before,
        $sformatf("after i_rst_n: %0d frames lost, US_FRAME %0d for %0d delivered", sb.us_skipped,
                  delta[EV_US_FRAME], sb.us_matched - matched_before));
  check_ownership(1);
  poll_on = 1'b0;
  $display("RESULT: 1g_resets lost_in_reset=%0d delivered_after=%0d", lost_in_reset, sb.us_matched);
endtask

// (l) ONU REQUESTS IN 1G BURSTS

// Frames that a 1G ONU sends with another link's LLID are dropped, each once,
// and counted on the port and on the window's link. Then a 1G ONU without FEC
// and one with FEC ask to deregister a link in a unicast 1G burst.
task automatic test_1g_onu_requests();
  bit done;
  int wrong_onus[2] = '{0, 2};
  int wrong_links[2] = '{0, 0};
  int wrong_llids[2], other_llids[2], request_llids[2];
  int request_onus[2] = '{1, 2};
  logic [31:0] value;
  counters_t first_counts, counts, delta;
  set_limit(4_000_000);
  stats_setup();
  cfg_disc_period = 30_000;
  start_up_1g(400_000);
  poll_on = 1'b1;
  bring_up_1g(2, 2, 2000, 15_000, 700, 1_200_000, done);
  cfg_fec_1g = 1'b1;
  bring_up_1g(1, 2, 9000, 9000, 1000, 800_000, done);
  apb.write(A_CTRL, 32'h0);
  stats_mark_registered();
  for (int k = 0; k < pma.onus; k++) for (int l = 0; l < 2; l++) check_llid_1g(k, l, k == 2);
  read_counters(first_counts);

  // One frame with the next LLID among a few good ones, with and without FEC
  for (int i = 0; i < 2; i++) begin
    wrong_llids[i] = bm_dpi_onu_link_llid(wrong_onus[i], wrong_links[i]);
    other_llids[i] = (wrong_llids[i] + 1) & 8'hFF;
    check(mib.registered[other_llids[i]], $sformatf("LLID %0d, sent in place of %0d, is not another registered link",
                                                    other_llids[i], wrong_llids[i]));
    bm_dpi_onu_wrong_llid(wrong_onus[i], wrong_links[i], 1);
    stats_queue_link(wrong_onus[i], wrong_links[i], 4, 60, 600, 0, 0, 0);
  end
  stats_quiesce(1'b0);
  read_counters(counts);
  counter_delta(counts, first_counts, delta);
  check(delta[EV_US_LLID_DROP] == 2, $sformatf("US_LLID_DROP %0d for two frames with another LLID",
                                               delta[EV_US_LLID_DROP]));
  for (int i = 0; i < 2; i++) begin
    mib_read(wrong_llids[i], LINK_US_LLID_DROP, value);
    check(value == 1, $sformatf("US_LLID_DROP of LLID %0d is %0d, expected 1", wrong_llids[i], value));
    mib_read(other_llids[i], LINK_US_LLID_DROP, value);
    check(value == 0, $sformatf("US_LLID_DROP of LLID %0d, whose LLID the frame carried, is %0d", other_llids[i],
                                value));
  end

  // Link 0 of a 1G ONU without FEC and link 0 of one with FEC ask to deregister
  poll_on = 1'b1;
  for (int i = 0; i < 2; i++) begin
    request_llids[i] = bm_dpi_onu_link_llid(request_onus[i], 0);
    poll_llid[request_llids[i]] = 1'b0;
  end
  for (int i = 0; i < 2; i++) begin
    stats_wait_link_quiet(request_llids[i], 100_000);
    pma.reg_llid[request_llids[i]] = -1;
    bm_dpi_onu_dereg(request_onus[i], 0);
    host_grant(request_llids[i], host_grant_tq(request_llids[i], 0));
    wait_cycles(30_000);
    mib.registered[request_llids[i]] = 1'b0;
  end
  stats_quiesce(1'b0);
  read_counters(counts);
  counter_delta(counts, first_counts, delta);
  print_counters("counters", delta);
  for (int i = 0; i < 2; i++) begin
    check(bm_dpi_onu_link_state(request_onus[i], 0) == 0,
          $sformatf("1G ONU %0d link 0 still holds LLID %0d after its deregister request", request_onus[i],
                    request_llids[i]));
    check(pma.reg_llid[request_llids[i]] == 8'h02,
          $sformatf("REGISTER flags 0x%0h to LLID %0d, expected a deregister REGISTER", pma.reg_llid[request_llids[i]],
                    request_llids[i]));
    apb.read(A_LLID_STATE + 16'(4 * request_llids[i]), value);
    check(value[1:0] == LLID_QUARANTINE && value[LLID_STATE_1G] && value[LLID_STATE_FEC] == (i == 1),
          $sformatf("LLID_STATE[%0d] = 0x%0h after the deregister request, expected QUARANTINE, 1G and FEC %0b",
                    request_llids[i], value, i == 1));
    check(bm_dpi_onu_link_state(request_onus[i], 1) == 2,
          $sformatf("1G ONU %0d lost link 1 with the request of link 0", request_onus[i]));
  end
  check(delta[EV_DEREG] == 2, $sformatf("DEREG %0d for two deregister requests", delta[EV_DEREG]));
  check(delta[EV_US_LLID_DROP] == 2, $sformatf("US_LLID_DROP %0d at the end", delta[EV_US_LLID_DROP]));
  check(delta[EV_BURST_UNEXPECTED] == 0 && delta[EV_BURST_MISSED] == 0,
        $sformatf("BURST_UNEXPECTED %0d, BURST_MISSED %0d", delta[EV_BURST_UNEXPECTED], delta[EV_BURST_MISSED]));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  stats_check_all("1g_onu_requests");
  check_reads("1g_onu_requests");
  stats_check_ports(counts);
  stats_bench_checks("1g_onu_requests");
  $display("RESULT: 1g_onu_requests us_frames=%0d llid_drop=%0d dereg=%0d bursts_1g=%0d", sb.us_matched,
           delta[EV_US_LLID_DROP], delta[EV_DEREG], pma.bursts_1g);
endtask

// (l) /V/ IN AN FEC FRAME

// One FEC frame of 326 bytes a burst, followed by the burst's REPORT. The
// frame goes clean, with /V/ in place of its first, a middle and its last
// parity byte, with /V/ in its data, and clean again. Every /V/ frame is
// dropped and counted once as a coding drop, and the REPORT after it is taken.
task automatic test_1g_fec_v();
  bit done;
  counters_t first_counts, last_counts, delta;
  counters_1g_t first_1g, last_1g, delta_1g;
  int link_words[3] = '{LINK_US_FRAMES, LINK_US_CODE_DROP, LINK_MPCP_REPORT};
  longint link_first[3], link_delta[3];
  int places[6];  // parity byte of the /V/, -1 in the data, -2 none
  int llid, parity, frames_before, errored_before, delivered, id, dropped;
  longint landed;
  logic [31:0] value;
  string label;
  set_limit(1_500_000);
  cfg_disc_period = 30_000;
  start_up_1g(2_000_000);
  poll_on = 1'b1;
  cfg_fec_1g = 1'b1;
  bring_up_1g(1, 1, 3000, 3000, 1000, 600_000, done);
  apb.write(A_CTRL, 32'h0);
  llid = bm_dpi_onu_link_llid(0, 0);
  if (llid < 0) return;
  check_llid_1g(0, 0, 1'b1);
  poll_on = 1'b0;
  wait (!poll_busy);
  wait_cycles(20_000);
  sb.marked_checked = 1'b1;
  bm_dpi_onu_report_last(0, 1);

  // 326 bytes with FCS are m = 333 protected bytes in two blocks
  parity = 16 * ((326 + 7 + 238) / 239);
  places = '{-2, 0, parity / 2 + 4, parity - 1, -1, -2};
  foreach (places[c]) begin
    int ids[$];
    bit clean = places[c] == -2;
    label = clean ? "clean FEC frame" : places[c] < 0 ? "FEC frame with /V/ in its data" :
        $sformatf("FEC frame with /V/ as parity byte %0d of %0d", places[c], parity);
    ids.push_back(random_frame(322, 322));
    void'(bm_dpi_onu_enqueue(0, 0, ids[0]));
    if (!clean) pma.error_1g_plan[llid].push_back(places[c]);
    pma.clear_expect_1g();
    read_counters(first_counts);
    read_counters_1g(first_1g);
    foreach (link_words[w]) begin
      apb.read(A_MIB + 16'(128 * llid + 4 * link_words[w]), value);
      link_first[w] = value;
    end
    frames_before = sink.frames;
    errored_before = sink.errored;
    landed = pma.llid_burst_cycle[llid];
    host_grant(llid, host_grant_tq(llid, queued_units(llid, ids)));
    for (int waited = 0; pma.llid_burst_cycle[llid] == landed && waited < 200_000; waited += 20) wait_cycles(20);
    if (pma.llid_burst_cycle[llid] == landed) begin
      check(1'b0, $sformatf("%s: no burst for its grant", label));
      continue;
    end

    // The burst holds the frame and then its REPORT
    id = pma.llid_burst_id[llid];
    check(bm_dpi_burst_info(id, BI_FRAMES) == 1 && bm_dpi_burst_info(id, BI_MPCP) == 1 &&
          bm_dpi_burst_info(id, BI_MPCP_FIRST) == bat_tb_pkg::OPC_REPORT && bm_dpi_burst_info(id, BI_FEC) == 1 &&
          bm_dpi_burst1g_frame(id, 1, BF_LEN) == 326 &&
          bm_dpi_burst1g_frame(id, 0, BF_START) > bm_dpi_burst1g_frame(id, 1, BF_START),
          $sformatf("%s: the burst is not the frame followed by a REPORT", label));
    check(pma.error_1g_plan[llid].size() == 0, $sformatf("%s: the /V/ was not placed", label));

    // The frame's outcome and the REPORT, through the per-link counters
    wait_cycles(6000);
    read_counters(last_counts);
    read_counters_1g(last_1g);
    counter_delta(last_counts, first_counts, delta);
    delta_1g_of(last_1g, first_1g, delta_1g);
    foreach (link_words[w]) begin
      apb.read(A_MIB + 16'(128 * llid + 4 * link_words[w]), value);
      link_delta[w] = value - link_first[w];
    end
    delivered = sink.frames - frames_before;
    dropped += int'(delta[EV_US_CODE_DROP]);
    print_counters(label, delta);
    $display("1G counters: %s", counters_1g_text(delta_1g));
    check(delivered == int'(clean),
          $sformatf("%s: %0d frame(s) delivered on o_us, %0d with TUSER error, expected %0d", label, delivered,
                    sink.errored - errored_before, clean));
    check(delta[EV_US_FRAME] == clean && delta[EV_US_CODE_DROP] == !clean,
          $sformatf("%s: US_FRAME %0d and US_CODE_DROP %0d, expected %0d and %0d", label, delta[EV_US_FRAME],
                    delta[EV_US_CODE_DROP], clean, !clean));
    check(link_delta[0] == clean && link_delta[1] == !clean,
          $sformatf("%s: link US_FRAMES %0d and US_CODE_DROP %0d, expected %0d and %0d", label, link_delta[0],
                    link_delta[1], clean, !clean));
    check(delta[EV_US_MPCP] == 1 && link_delta[2] == 1,
          $sformatf("%s: the REPORT after it counted %0d in US_MPCP and %0d in MPCP_REPORT, expected 1", label,
                    delta[EV_US_MPCP], link_delta[2]));
    check(delta[EV_BURST_OK] == 1, $sformatf("%s: BURST_OK %0d, expected 1", label, delta[EV_BURST_OK]));
    check_fault_counts(delta, delta_1g);
    apb.read(A_RTT + 16'(4 * llid), value);
    check(int'(value[15:0]) == pma.measured_rtt[llid],
          $sformatf("%s: RTT %0d, the REPORT after it gives %0d", label, value[15:0], pma.measured_rtt[llid]));
  end
  check(sb.us_skipped == 0 && sb.us_matched == 2,
        $sformatf("%0d clean frames matched, %0d lost, expected 2 and 0", sb.us_matched, sb.us_skipped));
  $display("RESULT: 1g_fec_v bursts=%0d us_frames=%0d code_drops=%0d", $size(places), sb.us_matched, dropped);
endtask

// DISPATCH

task automatic run_test_1g(string name, output bit found);
  found = 1'b1;
  case (name)
    "1g_register": test_1g_register();
    "1g_traffic": test_1g_traffic();
    "1g_ranging": test_1g_ranging();
    "1g_alternate": test_1g_alternate();
    "1g_context": test_1g_context();
    "1g_fec_min": fec_full_rate(1'b0);
    "1g_fec_mix": fec_full_rate(1'b1);
    "1g_line_errors": test_1g_line_errors();
    "1g_discovery": test_1g_discovery();
    "1g_switch_errors": test_1g_switch_errors();
    "1g_backpressure": test_1g_backpressure();
    "1g_resets": test_1g_resets();
    "1g_onu_requests": test_1g_onu_requests();
    "1g_fec_v": test_1g_fec_v();
    default: found = 1'b0;
  endcase
endtask
