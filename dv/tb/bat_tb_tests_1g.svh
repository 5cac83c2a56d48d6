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
//   port counters must count for them.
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
  int events[4] = '{EV_US_CODE_DROP, EV_US_CRC8_DROP, EV_US_FCS_DROP, EV_US_FEC_MARKED};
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
  start_up_1g(max_overheads ? 600_000 : 100_000);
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
  // The fiber model draws each delay to the line bit, about an eighth of a UI
  bring_up_1g(8, 1, 0, 20_000, 600, 2_000_000, done);
  apb.write(A_CTRL, 32'h0);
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
  poll_on = 1'b0;
  $display("RESULT: 1g_ranging rtt_worst_error_tq=%0.3f rtt_mean_error_tq=%0.3f", rtt_worst, rtt_mean_error);
endtask

// DISPATCH

task automatic run_test_1g(string name, output bit found);
  found = 1'b1;
  case (name)
    "1g_register": test_1g_register();
    "1g_traffic": test_1g_traffic();
    "1g_ranging": test_1g_ranging();
    default: found = 1'b0;
  endcase
endtask
