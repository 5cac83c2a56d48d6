// COMMON STEPS

// Reset, timing configuration, and the discovery hold shortened for a first
// start. A non-zero start_tq moves localTime there right after the sweep.
task automatic start_up(int onu_timeout, int unsigned start_tq = 0);
  reset_all();
  start_after_reset(onu_timeout, start_tq);
endtask

// The steps of start_up that follow the reset, for a test that reads the
// reset values first
task automatic start_after_reset(int onu_timeout, int unsigned start_tq = 0);
  logic [31:0] status;
  int polls = 0;
  cfg_onu_timeout = onu_timeout;
  if (start_tq != 0) preset_local_time(start_tq);
  apb.write(A_ONU_TIMEOUT, 32'd200);
  do begin
    apb.read(A_STATUS, status);
    polls++;
    wait_cycles(20);
  end while (status[STATUS_DISC_HOLD] && polls < 500);
  // The hold is ONU_TIMEOUT plus 6,400 TQ, 8,250 cycles here
  check(!status[STATUS_DISC_HOLD], "STATUS.DISC_HOLD still set 10,000 cycles after a 200 TQ ONU_TIMEOUT");
  configure_timing();
endtask

// Random client frame of 64 to 2,000 bytes with FCS
function automatic int random_frame(int min_len = 60, int max_len = 1996);
  return bm_dpi_frame_new(rng.range(min_len, max_len), longint'(rng.next()));
endfunction

function automatic int registered_llids(output int llids[$]);
  llids.delete();
  for (int k = 0; k < pma.onus; k++)
    for (int l = 0; l < 2; l++)
      if (bm_dpi_onu_link_state(k, l) == 2) llids.push_back(bm_dpi_onu_link_llid(k, l));
  return llids.size();
endfunction

// Queues upstream frames on every registered link of the model
task automatic queue_upstream(int per_link);
  for (int k = 0; k < pma.onus; k++)
    for (int l = 0; l < 2; l++)
      if (bm_dpi_onu_link_state(k, l) == 2)
        for (int i = 0; i < per_link; i++) void'(bm_dpi_onu_enqueue(k, l, random_frame()));
endtask

function automatic int onu_queued();
  int total = 0;
  for (int k = 0; k < pma.onus; k++) for (int l = 0; l < 2; l++) total += bm_dpi_onu_link_queue(k, l);
  return total;
endfunction

// Waits until the ONU queues and the upstream scoreboard are empty
task automatic wait_upstream(int limit_cycles, output bit done);
  int waited = 0;
  while ((onu_queued() > 0 || sb.us_outstanding() > 0) && waited < limit_cycles) begin
    wait_cycles(500);
    waited += 500;
  end
  done = onu_queued() == 0 && sb.us_outstanding() == 0;
endtask

function automatic void counter_delta(counters_t last_counts, counters_t first_counts, output counters_t delta);
  for (int n = 0; n < COUNTERS; n++) delta[n] = last_counts[n] - first_counts[n];
endfunction

// Checks the line-side error counters that no test here should move. Two
// discovery bursts that overlap may damage each other, so each such overlap in
// the model allows two damaged bursts.
task automatic check_clean(counters_t counts, bit missed_allowed = 1'b0);
  int damaged = 2 * pma.disc_collisions;
  check(counts[EV_FEC_BUF_FATAL] == 0, "FEC_BUF_FATAL counted");
  check(counts[EV_BURST_UNEXPECTED] == 0, $sformatf("%0d unexpected bursts", counts[EV_BURST_UNEXPECTED]));
  check(counts[EV_BURST_CUT] <= damaged, $sformatf("%0d bursts cut", counts[EV_BURST_CUT]));
  check(counts[EV_FEC_CW_FAIL] <= 2 * damaged, $sformatf("%0d upstream codewords failed", counts[EV_FEC_CW_FAIL]));
  check(counts[EV_US_CRC8_DROP] + counts[EV_US_LLID_DROP] + counts[EV_US_FCS_DROP] + counts[EV_US_CODE_DROP] <= damaged,
        "upstream frames dropped for a check");
  check(counts[EV_US_MPCP_DROP] <= damaged, $sformatf("%0d MPCP frames dropped", counts[EV_US_MPCP_DROP]));
  if (!missed_allowed)
    check(counts[EV_BURST_MISSED] == 0, $sformatf("%0d bursts missed", counts[EV_BURST_MISSED]));
  check(bm_dpi_ds_stat(3) == 0 && bm_dpi_ds_stat(4) <= sync_losses_allowed,
        $sformatf("downstream line: %0d codewords failed, %0d sync losses", bm_dpi_ds_stat(3), bm_dpi_ds_stat(4)));
  $display("RESULT: discovery_overlaps=%0d collisions=%0d cw_failed=%0d bursts_cut=%0d", pma.disc_collisions,
           counts[EV_COLLISION], counts[EV_FEC_CW_FAIL], counts[EV_BURST_CUT]);
endtask

// (a) DOWNSTREAM BROADCAST

task automatic test_ds_bcast();
  int first, loaded, sent;
  counters_t counts;
  set_limit(600_000);
  reset_all();
  src.gap_max = 20;
  src.gap_permille = 300;

  // Frames built with scapy, then random ones, all broadcast
  loaded = bm_dpi_frame_load({data_dir, "/frames_client.hex"}, 400, first);
  if (loaded <= 0) loaded = bm_dpi_frame_load("dv/tests/cases/frames_client.hex", 400, first);
  check(loaded > 0, "no client frames to load");
  for (int i = 0; i < loaded; i++) src.send(first + i, rng.range(0, 255), 1'b1);
  for (int i = 0; i < 300; i++) src.send(random_frame(14, 1996), rng.range(0, 255), 1'b1);
  sent = loaded + 300;

  // A unicast frame to an LLID that is not registered is dropped
  for (int i = 0; i < 3; i++) src.send(random_frame(), 17 + i, 1'b0, 1'b0, -1, 1'b0);
  drain(400_000);

  read_counters(counts);
  print_counters("counters", counts);
  check(sb.ds_matched == sent, $sformatf("%0d of %0d broadcast frames arrived intact", sb.ds_matched, sent));
  check(sb.ds_outstanding() == 0, "frames still outstanding");
  check(counts[EV_DS_FRAME] == sent, $sformatf("DS_FRAME %0d, %0d sent", counts[EV_DS_FRAME], sent));
  check(counts[EV_DS_UNREG_DROP] == 3, $sformatf("DS_UNREG_DROP %0d, expected 3", counts[EV_DS_UNREG_DROP]));
  check(counts[EV_DS_RESET_DISCARD] == 1,
        $sformatf("DS_RESET_DISCARD %0d, expected 1 for the first frame after reset", counts[EV_DS_RESET_DISCARD]));
  check_clean(counts);
  $display("RESULT: ds_bcast frames=%0d pad_nonzero=%0d gates=%0d", sb.ds_matched, sb.ds_pad_nonzero, pma.gates);
endtask

// DOWNSTREAM ERRORS

task automatic test_ds_errors();
  counters_t counts;
  set_limit(300_000);
  reset_all();
  for (int i = 0; i < 5; i++) src.send(random_frame(), 0, 1'b1);
  src.send(random_frame(200, 600), 0, 1'b1, 1'b1);           // TUSER error
  for (int i = 0; i < 5; i++) src.send(random_frame(), 0, 1'b1);
  src.send(bm_dpi_frame_new(2100, longint'(rng.next())), 0, 1'b1);  // 2,104 bytes with FCS
  src.send(bm_dpi_frame_new(1997, longint'(rng.next())), 0, 1'b1);  // 2,001 bytes with FCS
  for (int i = 0; i < 5; i++) src.send(random_frame(), 0, 1'b1);
  src.send(random_frame(400, 900), 0, 1'b1, 1'b0, 7);        // TVALID falls before beat 7
  for (int i = 0; i < 5; i++) src.send(random_frame(), 0, 1'b1);
  drain(100_000);

  read_counters(counts);
  print_counters("counters", counts);
  check(counts[EV_DS_CLIENT_ERR] == 1, $sformatf("DS_CLIENT_ERR %0d, expected 1", counts[EV_DS_CLIENT_ERR]));
  check(counts[EV_DS_OVERSIZE] == 2, $sformatf("DS_OVERSIZE %0d, expected 2", counts[EV_DS_OVERSIZE]));
  check(counts[EV_DS_UNDERRUN] == 1, $sformatf("DS_UNDERRUN %0d, expected 1", counts[EV_DS_UNDERRUN]));
  check(counts[EV_DS_FRAME] == 24, $sformatf("DS_FRAME %0d, expected 24", counts[EV_DS_FRAME]));
  check(sb.ds_matched == 20 && sb.ds_errored == 4,
        $sformatf("%0d good and %0d errored frames on the line, expected 20 and 4", sb.ds_matched, sb.ds_errored));
  check_clean(counts);
endtask

// DOWNSTREAM THROUGHPUT AND CODEWORD BOUNDARIES

task automatic test_ds_throughput();
  int frames;
  real line_cycles, bound_cycles, ratio;
  counters_t counts;
  logic [31:0] status;
  set_limit(3_000_000);
  if (!$value$plusargs("frames=%d", frames)) frames = 2000;
  reset_all();
  src.gap_max = 0;
  for (int i = 0; i < frames; i++) src.send(random_frame(), 0, 1'b1);
  drain(2_500_000);

  read_counters(counts);
  apb.read(A_STATUS, status);
  check(sb.ds_matched == frames, $sformatf("%0d of %0d frames arrived intact", sb.ds_matched, frames));
  check(!status[STATUS_FEC_FATAL] && counts[EV_FEC_BUF_FATAL] == 0, "FEC buffer overflow");

  // The first /S/ block to the block of the last /T/, against the exact bound
  line_cycles = real'(pma.last_end_block - pma.first_start_block + 1) / 2.0;
  bound_cycles = bm_dpi_ds_bound_cycles(pma.client_bytes, pma.client_frames);
  ratio = bound_cycles / line_cycles;
  $display("RESULT: ds_throughput frames=%0d bytes=%0d line_cycles=%0.1f bound_cycles=%0.1f ratio=%0.5f",
           pma.client_frames, pma.client_bytes, line_cycles, bound_cycles, ratio);
  $display("RESULT: ds_codeword_ends exact=%0d one_byte_past=%0d", pma.cw_end_exact, pma.cw_end_past);
  check(ratio >= 0.999, $sformatf("throughput %0.5f of the exact bound, target 0.999", ratio));
  check(pma.cw_end_exact > 0, "no frame ended exactly on a codeword boundary");
  check(pma.cw_end_past > 0, "no frame ended one byte past a codeword boundary");
  check_clean(counts);
endtask

// (b) DISCOVERY AND REGISTRATION

task automatic test_register();
  bit done;
  real rtt_worst, clock_worst, clock_spread;
  counters_t counts;
  int onus;
  logic [31:0] value;
  set_limit(1_500_000);
  if (!$value$plusargs("onus=%d", onus)) onus = 8;
  cfg_disc_period = 20_000;
  start_up(60_000);
  poll_on = 1'b1;
  bring_up(onus, 1, 0, 20_000, 600, 1_200_000, done);
  wait_cycles(5000);

  read_counters(counts);
  print_counters("counters", counts);
  check_ownership(1);
  check_rtt(1, rtt_worst);
  check_onu_clocks(pma.strict_time, clock_worst, clock_spread);
  for (int k = 0; k < onus; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0);
    longint mac = bm_dpi_onu_link_mac(k, 0);
    if (llid < 0) continue;
    apb.read(A_LLID_STATE + 16'(4 * llid), value);
    check(value[1:0] == LLID_REGISTERED, $sformatf("LLID_STATE[%0d] = %0d", llid, value[1:0]));
    apb.read(A_ONU_MAC_LO + 16'(4 * llid), value);
    check(value == mac[31:0], $sformatf("ONU_MAC_LO[%0d] = 0x%08h", llid, value));
    apb.read(A_ONU_MAC_HI + 16'(4 * llid), value);
    check(value[15:0] == mac[47:32], $sformatf("ONU_MAC_HI[%0d] = 0x%04h", llid, value[15:0]));
  end
  check(counts[EV_REG_DONE] == onus, $sformatf("REG_DONE %0d for %0d ONUs", counts[EV_REG_DONE], onus));
  check(counts[EV_DEREG] == 0, $sformatf("DEREG %0d", counts[EV_DEREG]));
  check_clean(counts);
  $display("RESULT: register onus=%0d rtt_worst_error_tq=%0.3f rtt_mean_error_tq=%0.3f onu_clock_worst_error_tq=%0.3f onu_clock_spread_tq=%0.3f timestamp_worst_error_tq=%0.3f cycles=%0d",
           onus, rtt_worst, rtt_mean_error, clock_worst, clock_spread, pma.ts_error_worst, cycle);
  poll_on = 1'b0;
endtask

// (c) CLIENT TRAFFIC BOTH WAYS WITH HOST GRANTS

// With olt_only set, downstream frames go only to LLIDs that the OLT has
// registered, for tests in which ONUs are still joining
task automatic traffic_round(int per_link_up, int down_frames, bit olt_only = 1'b0);
  int llids[$];
  bit [255:0] bitmap;
  void'(registered_llids(llids));
  if (olt_only) begin
    registered_bitmap(bitmap);
    llids = llids.find(llid) with (bitmap[llid]);
  end
  queue_upstream(per_link_up);
  for (int i = 0; i < down_frames; i++) begin
    if (rng.chance(100)) src.send(random_frame(), 0, 1'b1);
    else src.send(random_frame(), llids[rng.range(0, llids.size() - 1)], 1'b0);
  end
endtask

task automatic test_traffic();
  bit done;
  counters_t first_counts, last_counts, delta;
  set_limit(2_500_000);
  cfg_disc_period = 30_000;
  // The idle stretch below must stay inside the MPCP timeout
  start_up(400_000);
  poll_on = 1'b1;
  src.gap_max = 8;
  src.gap_permille = 200;
  bring_up(4, 2, 500, 19_500, 700, 1_200_000, done);
  apb.write(A_CTRL, 32'h0);
  read_counters(first_counts);

  traffic_round(20, 300);
  wait_upstream(600_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  drain(200_000);

  // A long idle stretch, then traffic again
  poll_on = 1'b0;
  wait_cycles(150_000);
  poll_on = 1'b1;
  traffic_round(5, 50);
  wait_upstream(200_000, done);
  check(done, "upstream not delivered last_counts the idle stretch");
  drain(100_000);
  poll_on = 1'b0;
  wait_cycles(20_000);

  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(delta[EV_US_FRAME] == sb.us_matched, $sformatf("US_FRAME %0d, %0d delivered", delta[EV_US_FRAME], sb.us_matched));
  check(delta[EV_DS_GATE_CANCEL] == 0, $sformatf("%0d GATEs cancelled", delta[EV_DS_GATE_CANCEL]));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check(sb.ds_outstanding() == 0 && sb.ds_matched > 0, "downstream frames outstanding");
  check_ownership(2);
  check_clean(delta);
  $display("RESULT: traffic us_frames=%0d ds_frames=%0d grants=%0d bursts=%0d", sb.us_matched, sb.ds_matched,
           poll_grants, pma.bursts);
endtask

// (d) UPSTREAM CLIENT BACKPRESSURE

task automatic test_us_backpressure();
  bit done;
  counters_t first_counts, last_counts, delta;
  int settled;
  set_limit(2_000_000);
  cfg_disc_period = 30_000;
  start_up(100_000);
  poll_on = 1'b1;
  bring_up(2, 1, 1000, 8000, 800, 800_000, done);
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
    traffic_round(60, 0);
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
  $display("RESULT: us_backpressure sent=%0d delivered=%0d dropped=%0d", sb.us_sent, sb.us_matched,
           delta[EV_US_OVERFLOW_DROP]);
endtask

// (e) DATAPATH RESET IN MID-TRAFFIC

task automatic test_rst_datapath();
  bit done, error;
  logic [31:0] value, status;
  counters_t first_counts, last_counts, delta;
  int registers_before, timeout, lost_in_reset, tries;
  set_limit(3_000_000);
  cfg_disc_period = 30_000;
  timeout = 60_000;
  start_up(timeout);
  poll_on = 1'b1;
  bring_up(4, 1, 0, 20_000, 700, 1_000_000, done);
  src.gap_max = 4;
  src.gap_permille = 100;
  traffic_round(30, 200);
  wait_cycles(20_000);

  // Reset the datapath alone, inside a downstream frame
  poll_on = 1'b0;
  for (int i = 0; i < 256; i++) poll_llid[i] = 1'b0;
  for (int i = 0; i < 20; i++) src.send(random_frame(1000, 1996), 0, 1'b1);
  wait (src.in_frame);
  sb.ds_cut_allowed = 1'b1;
  sync_losses_allowed++;
  rst_n <= 1'b0;
  wait_cycles(6);
  rst_n <= 1'b1;

  // An access in the first cycle after the reset ends, to a flop and a RAM window
  apb.read_status(A_ID, value, error);
  check(!error && value == ID_VALUE, $sformatf("ID read in the first cycle after i_rst_n: 0x%08h, error %0b", value, error));
  apb.read_status(A_RTT, value, error);
  check(error, "RAM window read during the sweep completed without PSLVERR");
  wait_sweep();
  sb.ds_flush();
  apb.read(A_LASER_ON, value);
  check(value == 32, $sformatf("LASER_ON %0d after i_rst_n, reset value 32", value));
  apb.read(A_STATUS, status);
  check(status[STATUS_DISC_HOLD], "discovery not held after i_rst_n");

  // Bursts granted before the reset may still land; they are left out of the counts
  registers_before = pma.registers;
  cfg_onu_timeout = timeout;
  configure_timing();
  apb.write(A_CTRL, 32'h1);
  src.gap_max = 0;
  for (int i = 0; i < 20; i++) src.send(random_frame(), 0, 1'b1);
  wait_cycles(40_000);

  // Frames of bursts granted before the reset land outside every window of the
  // reset OLT. They are discarded whole and counted as unexpected bursts.
  lost_in_reset = sb.us_settle();
  sb.us_skipped = 0;
  sb.ds_cut_allowed = 1'b0;
  read_counters(first_counts);
  check(first_counts[EV_DS_RESET_DISCARD] == 1,
        $sformatf("DS_RESET_DISCARD %0d, expected 1", first_counts[EV_DS_RESET_DISCARD]));
  if (lost_in_reset > 0)
    check(first_counts[EV_BURST_UNEXPECTED] > 0,
          $sformatf("%0d frames of pre-reset bursts lost with no unexpected burst counted", lost_in_reset));

  // The ONUs keep their LLIDs until their own timeout, and the OLT hands none out
  wait_cycles(timeout * 5 / 4 - 45_000);
  apb.read(A_STATUS, status);
  check(status[STATUS_DISC_HOLD], "discovery hold ended before ONU_TIMEOUT");
  check(pma.registers == registers_before, "a REGISTER was sent during the discovery hold");

  // Until its own timeout an ONU still counts itself registered from before
  // the reset, so the wait for the new registrations starts after it
  for (int k = 0; k < pma.onus; k++) begin
    tries = 0;
    while (bm_dpi_onu_count(k, ONU_TIMEOUT) == 0 && tries < 100) begin
      wait_cycles(1000);
      tries++;
    end
    check(bm_dpi_onu_count(k, ONU_TIMEOUT) == 1, $sformatf("ONU %0d did not time out after i_rst_n", k));
  end

  // Every ONU registers again, and traffic resumes. An ONU counts itself
  // registered once it sends REGISTER_ACK, and the OLT only when it arrives.
  poll_on = 1'b1;
  wait_both_registered(1, 800_000, done);
  check(done, "ONUs did not register again after i_rst_n");
  check_ownership(1);
  traffic_round(5, 20);
  wait_upstream(300_000, done);
  check(done, "upstream traffic did not resume after i_rst_n");
  drain(100_000);
  poll_on = 1'b0;
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost after the reset", sb.us_skipped));
  for (int k = 0; k < pma.onus; k++)
    check(bm_dpi_onu_count(k, ONU_TIMEOUT) == 1, $sformatf("ONU %0d did not time out once", k));
  check_clean(delta);
  $display("RESULT: rst_datapath reregistered=%0d cut_frames=%0d", pma.onus, sb.ds_cut);
endtask

// DATAPATH RESET INSIDE A DOWNSTREAM BROADCAST FRAME

task automatic test_ds_rst_midframe();
  counters_t counts;
  int long_frame, taken;
  set_limit(300_000);
  reset_all();
  for (int i = 0; i < 10; i++) src.send(random_frame(), 0, 1'b1);
  drain(50_000);

  // The client is not reset and finishes its frame last_counts the sweep
  long_frame = bm_dpi_frame_new(1996, longint'(rng.next()));
  src.send(long_frame, 0, 1'b1, 1'b0, -1, 1'b0);
  taken = src.accepted;
  for (int i = 0; i < 10; i++) src.send(random_frame(), 0, 1'b1);
  wait (src.accepted == taken + 1);
  wait_cycles(40);
  sb.ds_cut_allowed = 1'b1;
  sync_losses_allowed++;
  rst_n <= 1'b0;
  wait_cycles(4);
  rst_n <= 1'b1;
  @(posedge clk);
  wait_sweep();

  // Frames that follow the cut one arrive, the cut one never does
  wait_cycles(3000);
  sb.ds_cut_allowed = 1'b0;
  for (int i = 0; i < 10; i++) src.send(random_frame(), 0, 1'b1);
  drain(50_000);
  read_counters(counts);
  print_counters("counters", counts);
  check(counts[EV_DS_RESET_DISCARD] == 1, $sformatf("DS_RESET_DISCARD %0d, expected 1", counts[EV_DS_RESET_DISCARD]));
  check(counts[EV_DS_FRAME] == 10 + 10,
        $sformatf("DS_FRAME %0d last_counts the reset, expected the 10 queued behind the cut frame and 10 more",
                  counts[EV_DS_FRAME]));
  check(sb.ds_matched == 30, $sformatf("%0d frames matched, expected 30", sb.ds_matched));
  check_clean(counts);
endtask

// APB RESET IN MID-TRAFFIC WITH NON-DEFAULT CONFIGURATION

task automatic test_rst_apb();
  bit done, error;
  logic [31:0] value;
  counters_t first_counts, last_counts, delta;
  set_limit(2_000_000);
  cfg_disc_period = 30_000;
  cfg_laser_on = 40;
  cfg_laser_off = 36;
  cfg_sync_time = 60;
  cfg_guard = 6;
  start_up(100_000);
  apb.write(A_GATE_LEAD, 700);
  pma.gate_lead = 700;
  // REGISTER_ACK and REPORT after 100 TQ of laser on and sync
  apb.write(A_ACK_LEN, 150);
  apb.write(A_WIN_TOL, 3);
  apb.write(A_OLT_MAC_LO, 32'h1234_5678);
  apb.write(A_IRQ_ENABLE, 32'h01);
  poll_on = 1'b1;
  bring_up(3, 1, 2000, 15_000, 700, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  read_counters(first_counts);

  traffic_round(30, 200);
  wait_cycles(15_000);
  poll_on = 1'b0;
  wait_cycles(200);
  presetn <= 1'b0;
  wait_cycles(5);
  presetn <= 1'b1;
  apb.read_status(A_LASER_ON, value, error);
  check(!error && value == 40, $sformatf("LASER_ON read in the first cycle last_counts i_presetn: %0d, error %0b", value, error));
  apb.read(A_SYNC_TIME, value);
  check(value == 60, $sformatf("SYNC_TIME %0d last_counts i_presetn", value));
  apb.read(A_OLT_MAC_LO, value);
  check(value == 32'h1234_5678, "OLT_MAC_LO lost by i_presetn");
  apb.read(A_GATE_LEAD, value);
  check(value == 700, "GATE_LEAD lost by i_presetn");
  poll_on = 1'b1;

  wait_upstream(800_000, done);
  check(done, "upstream traffic did not complete across i_presetn");
  drain(100_000);
  poll_on = 1'b0;
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(delta[EV_DEREG] == 0, "an LLID was deregistered across i_presetn");
  check(sb.ds_outstanding() == 0, "downstream frames lost across i_presetn");
  check_clean(delta);
endtask

// DEREGISTERING AN LLID WITH A GRANT IN FLIGHT

// Every grant to a deregistered LLID ends as a cancelled GATE, a missed window
// or a discarded burst, and none of its frames reaches the client.
task automatic test_dereg_inflight();
  bit done;
  logic [31:0] value;
  counters_t first_counts, last_counts, delta;
  int llids[3];
  set_limit(2_000_000);
  cfg_disc_period = 30_000;
  start_up(80_000);
  poll_on = 1'b1;
  bring_up(3, 1, 10_000, 16_000, 700, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  poll_on = 1'b0;
  wait_cycles(20_000);
  read_counters(first_counts);
  for (int k = 0; k < 3; k++) llids[k] = bm_dpi_onu_link_llid(k, 0);
  queue_upstream(3);

  // DEREG right behind the host grant
  host_grant(llids[0], 3000);
  apb.write(A_DEREG, llids[0]);

  // DEREG once the GATE is on the line
  pma.gate_seen[llids[1]] = 1'b0;
  host_grant(llids[1], 3000);
  wait (pma.gate_seen[llids[1]]);
  apb.write(A_DEREG, llids[1]);

  // DEREG while the burst is on the fiber
  pma.llid_burst_cycle[llids[2]] = 0;
  host_grant(llids[2], 3000);
  wait (pma.llid_burst_cycle[llids[2]] != 0);
  apb.write(A_DEREG, llids[2]);
  for (int k = 0; k < 3; k++) poll_llid[llids[k]] = 1'b0;
  wait_cycles(30_000);
  void'(sb.us_settle());

  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  for (int k = 0; k < 3; k++) begin
    apb.read(A_LLID_STATE + 16'(4 * llids[k]), value);
    check(value[1:0] == LLID_QUARANTINE, $sformatf("LLID_STATE[%0d] = %0d after DEREG", llids[k], value[1:0]));
    check(pma.reg_llid[llids[k]] == 8'h02, $sformatf("no deregister REGISTER for LLID %0d", llids[k]));
    check(bm_dpi_onu_link_state(k, 0) == 0, $sformatf("ONU %0d still registered after DEREG", k));
  end
  check(delta[EV_DEREG] == 3, $sformatf("DEREG %0d, expected 3", delta[EV_DEREG]));
  check(delta[EV_DS_GATE_CANCEL] + delta[EV_BURST_MISSED] + delta[EV_BURST_DEREG] == 3,
        $sformatf("GATE_CANCEL %0d, BURST_MISSED %0d and BURST_DEREG %0d for three grants in flight",
                  delta[EV_DS_GATE_CANCEL], delta[EV_BURST_MISSED], delta[EV_BURST_DEREG]));
  check(delta[EV_BURST_DEREG] >= 1, "the burst already on the fiber was not discarded as BURST_DEREG");
  check(delta[EV_US_FRAME] == 0, "a frame was delivered from a deregistered LLID");

  // The ONUs register again, never on an LLID still in quarantine
  apb.write(A_CTRL, 32'h1);
  poll_on = 1'b1;
  wait_both_registered(1, 600_000, done);
  check(done, "ONUs did not register again after DEREG");
  for (int k = 0; k < 3; k++)
    for (int j = 0; j < 3; j++)
      check(bm_dpi_onu_link_llid(k, 0) != llids[j],
            $sformatf("ONU %0d registered on LLID %0d inside its quarantine", k, llids[j]));
  check_ownership(1);
  poll_on = 1'b0;
  check_clean(delta, 1'b1);
  $display("RESULT: dereg_inflight gate_cancel=%0d burst_missed=%0d burst_dereg=%0d", delta[EV_DS_GATE_CANCEL],
           delta[EV_BURST_MISSED], delta[EV_BURST_DEREG]);
endtask

// RTT DRIFT

task automatic test_rtt_drift();
  bit done;
  real worst;
  counters_t first_counts, last_counts, delta;
  set_limit(2_500_000);
  cfg_disc_period = 30_000;
  start_up(80_000);
  poll_on = 1'b1;
  bring_up(3, 1, 3000, 18_000, 700, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  read_counters(first_counts);

  // One line bit each way every 1,000 cycles, 4 TQ of round trip in all
  pma.drift_step = 1;
  pma.drift_period = 1000;
  pma.drift_limit = 2 * TQ_LINE_BITS;
  wait (pma.drift_total >= pma.drift_limit);
  traffic_round(10, 0);
  wait_upstream(400_000, done);
  check(done, "upstream traffic stalled under fiber drift");
  wait_cycles(10_000);
  check_rtt(1, worst);
  poll_on = 1'b0;
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered under drift", delta[EV_DEREG]));
  check(sb.us_skipped == 0, "upstream frames lost under drift");
  check_clean(delta);
  $display("RESULT: rtt_drift drift_tq=%0.2f rtt_worst_error_tq=%0.3f", 2.0 * pma.drift_total / TQ_LINE_BITS, worst);
endtask

// 128 ONUS

task automatic test_scale();
  bit done;
  real rtt_worst, clock_worst, clock_spread;
  counters_t counts;
  int onus, links;
  longint registered_at;
  set_limit(4_000_000);
  if (!$value$plusargs("onus=%d", onus)) onus = 128;
  if (!$value$plusargs("links=%d", links)) links = 1;
  cfg_disc_period = 60_000;
  cfg_disc_len = 20_000;
  start_up(250_000);
  poll_on = 1'b1;
  poll_max_tq = 400;
  bring_up(onus, links, 0, 20_000, 1000, 3_500_000, done);
  registered_at = cycle;
  apb.write(A_CTRL, 32'h0);
  traffic_round(2, 0);
  wait_upstream(600_000, done);
  check(done, "upstream frames not delivered from every link");
  poll_on = 1'b0;
  wait_cycles(30_000);

  read_counters(counts);
  print_counters("counters", counts);
  check_ownership(links);
  check_rtt(links, rtt_worst);
  check_onu_clocks(1'b0, clock_worst, clock_spread);
  check(counts[EV_REG_DONE] >= onus * links, $sformatf("REG_DONE %0d for %0d links", counts[EV_REG_DONE], onus * links));
  check(counts[EV_DEREG] == 0, $sformatf("DEREG %0d", counts[EV_DEREG]));
  check(sb.us_skipped == 0, "upstream frames lost");
  check_clean(counts);
  $display("RESULT: scale onus=%0d links=%0d registered_after_cycles=%0d collisions=%0d rtt_worst_error_tq=%0.3f",
           onus, links, registered_at, counts[EV_COLLISION], rtt_worst);
endtask

// DISCOVERY COLLISION

// Two ONUs answer one discovery window at its start. With in_burst clear their
// fibers differ by 101 line bits each way, so the bursts land 202 bits apart,
// neither delimiter survives and the OLT sees signal detect without one. With
// in_burst set they land 14,300 bits apart: the second burst's laser-on pattern
// covers the first one's end delimiter, and its own delimiter arrives in the
// last blocks of a codeword of the first burst, which now has no end. Later
// windows are long enough for random offsets to separate the two.
task automatic test_collision(bit in_burst);
  bit done;
  int need, llids[2], offset_bits;
  longint one_way;
  counters_t start_counts, window_counts, counts, delta;
  set_limit(1_500_000);
  cfg_disc_period = 20_000;
  start_up(100_000);
  need = bm_dpi_report_grant_tq(0, cfg_laser_on, cfg_sync_time);
  apb.write(A_DISC_LEN, need);
  one_way = longint'(5000) * 165 * 3125 / 10000;
  offset_bits = in_burst ? 7150 : 101;
  for (int k = 0; k < 2; k++) begin
    void'(pma.add_onu(5000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000));
    pma.set_fiber(k, one_way + offset_bits * k, one_way + offset_bits * k);
  end
  read_counters(start_counts);
  poll_on = 1'b1;
  apb.write(A_CTRL, 32'h1);

  // The first window only fits both bursts at its start
  wait (pma.bursts_disc >= 2);
  apb.write(A_DISC_LEN, 3000);
  wait_cycles(5000);
  read_counters(window_counts);
  counter_delta(window_counts, start_counts, delta);
  print_counters("first window", delta);
  check(pma.bursts_disc == 2 && pma.disc_collisions == 1,
        $sformatf("%0d discovery bursts and %0d overlaps in the first window, expected 2 and 1", pma.bursts_disc,
                  pma.disc_collisions));
  check(delta[EV_COLLISION] == 1, $sformatf("COLLISION %0d for two overlapping bursts, expected 1", delta[EV_COLLISION]));
  // Only the second burst of the in_burst case is whole, and its ONU is answered
  check(delta[EV_BURST_OK] == 2 * in_burst && delta[EV_US_MPCP] == in_burst && delta[EV_DS_REG_SENT] == in_burst,
        $sformatf("BURST_OK %0d, US_MPCP %0d and DS_REG_SENT %0d after the collided window, expected %0d, %0d, %0d",
                  delta[EV_BURST_OK], delta[EV_US_MPCP], delta[EV_DS_REG_SENT], 2 * in_burst, in_burst, in_burst));

  // Both register from later windows
  wait_both_registered(1, 1_000_000, done);
  check(done, "the two ONUs did not both register after their collision");
  for (int k = 0; k < 2; k++) llids[k] = bm_dpi_onu_link_llid(k, 0);
  check(llids[0] != llids[1], $sformatf("both ONUs registered on LLID %0d", llids[0]));
  apb.write(A_CTRL, 32'h0);
  wait_cycles(20_000);
  read_counters(counts);
  counter_delta(counts, start_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_REG_DONE] == 2, $sformatf("REG_DONE %0d, expected 2", delta[EV_REG_DONE]));
  check(delta[EV_COLLISION] >= 1 && delta[EV_COLLISION] <= pma.disc_collisions,
        $sformatf("COLLISION %0d for %0d overlaps", delta[EV_COLLISION], pma.disc_collisions));
  $display("RESULT: collision offset_bits=%0d windows=%0d discovery_bursts=%0d overlaps=%0d collisions=%0d llids=%0d,%0d",
           2 * offset_bits, pma.gates_disc, pma.bursts_disc, pma.disc_collisions, delta[EV_COLLISION], llids[0],
           llids[1]);
  check_ownership(1);
  poll_on = 1'b0;

  // The burst cut by the second delimiter fails its codewords; the line is clean after the first window
  counter_delta(counts, window_counts, delta);
  check_clean(delta);
endtask

// FULL FREE LIST

// 128 ONUs with two links each take all 256 LLIDs, the most the ONU model
// allows, and then a 129th ONU asks. The ONU timeout is long enough that no
// LLID needs a grant to stay registered.
task automatic test_deny();
  bit done;
  bit [255:0] bitmap;
  logic [31:0] value, mac_hi;
  int late, onu, link, waited;
  longint registered_at, mac;
  counters_t counts;
  set_limit(3_000_000);
  cfg_disc_period = 40_000;
  cfg_disc_len = 20_000;
  start_up(60_000_000);
  bring_up(128, 2, 0, 20_000, 1000, 2_600_000, done);
  registered_at = cycle;

  // Each LLID is REGISTERED and names, by its MAC, the one link that holds it
  registered_bitmap(bitmap);
  check(&bitmap, "not every LLID is REGISTERED");
  for (int w = 0; w < 8; w++) begin
    apb.read(A_ACTIVE + 16'(4 * w), value);
    check(value == 32'hFFFF_FFFF, $sformatf("ACTIVE[%0d] = 0x%08h", w, value));
  end
  for (int llid = 0; llid < 256; llid++) begin
    apb.read(A_ONU_MAC_LO + 16'(4 * llid), value);
    apb.read(A_ONU_MAC_HI + 16'(4 * llid), mac_hi);
    mac = {mac_hi[15:0], value};
    onu = int'((mac - ONU_MAC_BASE) / 2);
    link = int'((mac - ONU_MAC_BASE) % 2);
    check(mac >= ONU_MAC_BASE && onu < 128 && bm_dpi_onu_link_llid(onu, link) == llid,
          $sformatf("LLID %0d has ONU MAC 0x%012h, which is not the link that holds it", llid, mac));
  end
  check_ownership(2);

  // One ONU more meets an empty free list
  late = pma.add_onu(10_000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000);
  waited = 0;
  while (bm_dpi_onu_count(late, ONU_DENY_RX) < 2 && waited < 300_000) begin
    wait_cycles(1000);
    waited += 1000;
  end
  apb.write(A_CTRL, 32'h0);
  wait_cycles(30_000);

  read_counters(counts);
  print_counters("counters", counts);
  check(bm_dpi_onu_count(late, ONU_DENY_RX) >= 2,
        $sformatf("the 129th ONU received %0d denials", bm_dpi_onu_count(late, ONU_DENY_RX)));
  check(counts[EV_DENY] == pma.registers_deny && counts[EV_DENY] >= 2,
        $sformatf("DENY %0d for %0d REGISTERs with the deny flag", counts[EV_DENY], pma.registers_deny));
  check(pma.deny_mac == bm_dpi_onu_link_mac(late, 0), $sformatf("deny REGISTER sent to 0x%012h", pma.deny_mac));
  check(bm_dpi_onu_link_state(late, 0) == 0, "the 129th ONU holds an LLID");
  apb.read(A_IRQ_STATUS, value);
  check(value[3], "IRQ_STATUS.DENY not set");
  check(counts[EV_REG_DONE] == 256 && counts[EV_DEREG] == 0,
        $sformatf("REG_DONE %0d and DEREG %0d, expected 256 and 0", counts[EV_REG_DONE], counts[EV_DEREG]));
  check(counts[EV_DS_REG_SENT] == 256 + counts[EV_DENY],
        $sformatf("DS_REG_SENT %0d for 256 registrations and %0d denials", counts[EV_DS_REG_SENT], counts[EV_DENY]));
  registered_bitmap(bitmap);
  check(&bitmap, "an LLID left REGISTERED after the denials");
  check_ownership(2);
  check_clean(counts);
  $display("RESULT: deny onus=%0d llids=256 registered_after_cycles=%0d denied=%0d discovery_windows=%0d collisions=%0d",
           pma.onus, registered_at, counts[EV_DENY], pma.gates_disc, counts[EV_COLLISION]);
endtask

// LOST DEREGISTRATION

// The host deregisters ONU A right behind a GATE for it, and the deregister
// REGISTER is lost on the fiber, so A keeps its LLID until its own MPCP
// timeout. A sits at 20 km, the longest downstream delay. Its LLID must stay in
// quarantine until A has let it go, and registrations in between get others.
task automatic test_lost_dereg();
  bit done, b_checked;
  logic [31:0] state;
  int timeout, llid_a, llid_b, llid_c, waited;
  longint dereg_cycle, a_timeout_cycle, free_cycle, b_cycle;
  real quarantine_tq, margin_tq;
  counters_t first_counts, last_counts, delta;
  set_limit(2_000_000);
  cfg_disc_period = 30_000;
  timeout = 80_000;
  start_up(timeout);
  poll_on = 1'b1;
  bring_up(1, 1, 20_000, 20_000, 1000, 600_000, done);
  llid_a = bm_dpi_onu_link_llid(0, 0);
  read_counters(first_counts);

  // DEREG as soon as a GATE for A has left, its REGISTER dropped on the fiber
  pma.drop_dereg = 1'b1;
  pma.gate_seen[llid_a] = 1'b0;
  wait (pma.gate_seen[llid_a]);
  apb.write(A_DEREG, llid_a);
  dereg_cycle = cycle;
  poll_llid[llid_a] = 1'b0;
  wait_cycles(2000);
  apb.read(A_LLID_STATE + 16'(4 * llid_a), state);
  check(state[1:0] == LLID_QUARANTINE, $sformatf("LLID_STATE[%0d] = %0d after DEREG", llid_a, state[1:0]));
  check(pma.registers_dropped == 1, $sformatf("%0d deregister REGISTERs dropped, expected 1", pma.registers_dropped));
  check(bm_dpi_onu_link_llid(0, 0) == llid_a, "ONU A lost its LLID with its deregister REGISTER dropped");

  // ONU B registers while A may still hold its LLID, and the OLT releases it
  // only after A's own timeout
  void'(pma.add_onu(5000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000));
  llid_b = -1;
  waited = 0;
  while (free_cycle == 0 && waited < 400_000) begin
    if (a_timeout_cycle == 0 && bm_dpi_onu_count(0, ONU_TIMEOUT) > 0) a_timeout_cycle = cycle;
    if (llid_b < 0 && bm_dpi_onu_link_state(1, 0) == 2) begin
      llid_b = bm_dpi_onu_link_llid(1, 0);
      poll_llid[llid_b] = 1'b1;
      check(llid_b != llid_a, $sformatf("ONU B registered on LLID %0d, still in quarantine", llid_a));
    end
    if (llid_b >= 0 && !b_checked) begin
      apb.read(A_LLID_STATE + 16'(4 * llid_b), state);
      if (state[1:0] == LLID_REGISTERED) begin
        check_ownership(1, llid_a);
        b_checked = 1'b1;
        b_cycle = cycle;
      end
    end
    apb.read(A_LLID_STATE + 16'(4 * llid_a), state);
    if (state[1:0] == LLID_FREE) free_cycle = cycle;
    else if (state[1:0] != LLID_QUARANTINE) begin
      check(0, $sformatf("LLID %0d left quarantine as state %0d", llid_a, state[1:0]));
      break;
    end
    wait_cycles(250);
    waited += 250;
  end
  check(b_checked && (a_timeout_cycle == 0 || b_cycle < a_timeout_cycle),
        "ONU B did not register while ONU A still held its LLID");
  check(free_cycle > 0, $sformatf("LLID %0d still in quarantine %0d cycles after DEREG", llid_a, cycle - dereg_cycle));
  check(a_timeout_cycle > 0 && free_cycle > a_timeout_cycle,
        $sformatf("LLID %0d released at cycle %0d, ONU A timed out at cycle %0d", llid_a, free_cycle,
                  a_timeout_cycle));
  quarantine_tq = real'(free_cycle - dereg_cycle) * 0.8;
  margin_tq = real'(free_cycle - a_timeout_cycle) * 0.8;
  check(quarantine_tq >= timeout + ONU_DELAY_MAX_TQ,
        $sformatf("quarantine %0.0f TQ, shorter than ONU_TIMEOUT plus %0d", quarantine_tq, ONU_DELAY_MAX_TQ));
  check(quarantine_tq <= timeout + ONU_DELAY_MAX_TQ + 3 * 4096,
        $sformatf("quarantine %0.0f TQ, longer than ONU_TIMEOUT plus %0d and three last-seen units", quarantine_tq,
                  ONU_DELAY_MAX_TQ));

  // A registers again and C joins
  void'(pma.add_onu(12_000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000));
  wait_both_registered(1, 600_000, done);
  check(done, "ONUs A and C did not register after the quarantine");
  llid_c = bm_dpi_onu_link_llid(2, 0);
  check_ownership(1);
  apb.write(A_CTRL, 32'h0);
  poll_on = 1'b0;
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_DEREG] == 1, $sformatf("DEREG %0d, expected 1", delta[EV_DEREG]));
  check(bm_dpi_onu_count(0, ONU_TIMEOUT) == 1 && bm_dpi_onu_count(0, ONU_DEREG_RX) == 0,
        "ONU A did not keep its LLID until its own timeout");
  check_clean(delta, 1'b1);
  $display("RESULT: lost_dereg llid_a=%0d llid_b=%0d llid_c=%0d llid_a_again=%0d quarantine_tq=%0.0f release_after_onu_timeout_tq=%0.0f",
           llid_a, llid_b, llid_c, bm_dpi_onu_link_llid(0, 0), quarantine_tq, margin_tq);
endtask

// RAM WINDOWS UNDER TRAFFIC

localparam int WINDOWS = 7;
localparam int REPORT_SETTLE = 200;  // cycles from a burst's end to its REPORT in the tables

// The latest burst of an LLID that the OLT had surely taken in by a cycle, or -1
function automatic int settled_burst(int llid, longint at_cycle);
  for (int i = pma.llid_bursts[llid].size() - 1; i >= 0; i--)
    if (pma.llid_bursts[llid][i].end_cycle + REPORT_SETTLE < at_cycle) return i;
  return -1;
endfunction

// Holder of an LLID in the model, or -1
function automatic int holder(int llid, output int link);
  for (int k = 0; k < pma.onus; k++)
    for (int l = 0; l < 2; l++)
      if (bm_dpi_onu_link_llid(k, l) == llid) begin
        link = l;
        return k;
      end
  link = -1;
  return -1;
endfunction

logic [31:0] llid_cfg_written[256];  // zero after the sweep

// Reads window kind for one LLID and checks its value. LLID_CFG is written
// with a random value first.
task automatic check_window(int kind, int llid, output bit checked);
  logic [15:0] base[WINDOWS] = '{A_LLID_CFG, A_LLID_REPORT, A_RTT, A_ONU_MAC_LO, A_ONU_MAC_HI, A_LAST_SEEN, A_LLID_STATE};
  logic [31:0] value;
  longint start = cycle;
  if (kind == 0) begin
    llid_cfg_written[llid] = 32'(rng.next());
    apb.write(A_LLID_CFG + 16'(4 * llid), llid_cfg_written[llid]);
  end
  apb.read(base[kind] + 16'(4 * llid), value);
  check_window_value(kind, llid, value, start, checked);
endtask

// Checks a value of window kind for one LLID, read by an access that started
// at start. A registered LLID is checked once a burst since its registration
// has settled, an LLID that was never handed out against the reset values, and
// others not at all.
task automatic check_window_value(int kind, int llid, logic [31:0] value, longint start, output bit checked);
  logic [15:0] base[WINDOWS] = '{A_LLID_CFG, A_LLID_REPORT, A_RTT, A_ONU_MAC_LO, A_ONU_MAC_HI, A_LAST_SEEN, A_LLID_STATE};
  int onu, link, first;
  bit settled, unused;
  longint mac;
  real error;
  int unsigned low, high;

  onu = holder(llid, link);
  first = settled_burst(llid, start);
  settled = onu >= 0 && bm_dpi_onu_link_state(onu, link) == 2 && first >= 0;
  unused = onu < 0 && pma.reg_llid[llid] < 0;
  checked = kind == 0 || settled || unused;
  if (kind == 0) begin
    check(value == (llid_cfg_written[llid] & 32'hFFFF_7FFF),
          $sformatf("LLID_CFG[%0d] = 0x%08h after writing 0x%08h", llid, value, llid_cfg_written[llid]));
    return;
  end
  if (unused) begin
    check(value == 0, $sformatf("window 0x%04h of unused LLID %0d reads 0x%08h", base[kind], llid, value));
    return;
  end
  if (!settled) return;
  mac = bm_dpi_onu_link_mac(onu, link);
  case (kind)
    1: begin
      bit seen = 1'b0;
      for (int i = first; i < pma.llid_bursts[llid].size(); i++)
        if (pma.llid_bursts[llid][i].report_bytes == longint'(value)) seen = 1'b1;
      check(seen, $sformatf("LLID_REPORT[%0d] = %0d, not the latest REPORT (%0d) or a later one", llid, value,
                            pma.llid_bursts[llid][first].report_bytes));
    end
    2: begin
      error = real'(value[15:0]) - LDS_TQ - pma.fiber_rtt_tq(onu);
      check(error < 1.0 && error > -1.0 && value[31:16] == 0,
            $sformatf("RTT[%0d] = %0d, fiber round trip %0.2f TQ plus Lds", llid, value, pma.fiber_rtt_tq(onu)));
    end
    3: check(value == mac[31:0], $sformatf("ONU_MAC_LO[%0d] = 0x%08h, expected 0x%08h", llid, value, mac[31:0]));
    4: check(value == {16'h0, mac[47:32]}, $sformatf("ONU_MAC_HI[%0d] = 0x%08h", llid, value));
    5: begin
      // Any unit from the settled burst's delimiter, which its REPORT follows, up to now
      low = 32'((pma.llid_bursts[llid][first].bd_cycle - time_origin) * 4 / 5) >> 12;
      high = local_tq() >> 12;
      check(value[31:16] == 0 && 16'(value[15:0] - low[15:0]) <= 16'(high[15:0] - low[15:0]),
            $sformatf("LAST_SEEN[%0d] = 0x%04h, outside units 0x%04h to 0x%04h", llid, value, low[15:0], high[15:0]));
    end
    6: check(value == LLID_REGISTERED, $sformatf("LLID_STATE[%0d] = %0d", llid, value));
    default: ;
  endcase
endtask

task automatic test_apb_windows();
  bit done, error, checked;
  int llids[$], llid, other, reads[WINDOWS], value_checks[WINDOWS], window_wait[WINDOWS];
  string names[WINDOWS] = '{"llid_cfg", "llid_report", "rtt", "onu_mac_lo", "onu_mac_hi", "last_seen", "llid_state"};
  logic [15:0] base[WINDOWS] = '{A_LLID_CFG, A_LLID_REPORT, A_RTT, A_ONU_MAC_LO, A_ONU_MAC_HI, A_LAST_SEEN, A_LLID_STATE};
  logic [31:0] value;
  string line;
  counters_t first_counts, last_counts, delta;
  set_limit(2_500_000);
  cfg_disc_period = 20_000;
  start_up(400_000);
  poll_on = 1'b1;
  src.gap_max = 4;
  src.gap_permille = 100;
  bring_up(3, 2, 1000, 19_000, 800, 1_000_000, done);
  read_counters(first_counts);

  traffic_round(20, 200);

  // Two more ONUs join while the windows are read
  for (int round = 0; round < 80; round++) begin
    if (round == 5 || round == 30)
      void'(pma.add_onu(6000 + 100 * round, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000));
    void'(registered_llids(llids));
    for (int kind = 0; kind < WINDOWS; kind++) begin
      if (rng.chance(200)) llid = rng.range(128, 255);
      else llid = llids[rng.range(0, llids.size() - 1)];
      check_window(kind, llid, checked);
      reads[kind]++;
      value_checks[kind] += checked;
      if (apb.last_wait > window_wait[kind]) window_wait[kind] = apb.last_wait;
    end
    if (round % 10 == 9) traffic_round(5, 50, 1'b1);
    wait_cycles(rng.range(200, 1500));
  end

  // i_presetn cuts a read of each window short, and the next access starts in
  // the first cycle after it
  poll_on = 1'b0;
  wait (!poll_busy);
  void'(registered_llids(llids));
  llid = llids[0];
  for (int kind = 0; kind < WINDOWS; kind++) begin
    other = (kind + 3) % WINDOWS;
    apb.start_read(base[kind] + 16'(4 * llid));
    presetn <= 1'b0;
    @(posedge clk);
    apb.abandon();
    wait_cycles(2);
    presetn <= 1'b1;
    apb.read_status(base[other] + 16'(4 * llid), value, error);
    check(!error, $sformatf("PSLVERR on 0x%04h right after a cut read of 0x%04h", base[other], base[kind]));
    check(apb.last_wait <= HOST_WAIT_MAX,
          $sformatf("read of 0x%04h after a cut read waited %0d cycles", base[other], apb.last_wait));
    if (other != 0) check_window(other, llid, checked);
    wait_cycles(20);
  end
  poll_on = 1'b1;
  wait_cycles(20_000);
  apb.write(A_CTRL, 32'h0);
  poll_on = 1'b0;
  wait_cycles(20_000);

  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check(delta[EV_REG_DONE] == 2, $sformatf("%0d ONUs registered while the windows were read, expected 2",
                                          delta[EV_REG_DONE]));
  for (int kind = 0; kind < WINDOWS; kind++)
    check(value_checks[kind] >= 20, $sformatf("only %0d of %0d reads of %s had a known value", value_checks[kind],
                                              reads[kind], names[kind]));
  check(delta[EV_US_FRAME] > 0 && sb.ds_matched > 0, "no traffic while the windows were read");
  check_ownership(2);
  check_clean(delta);
  line = "RESULT: apb_windows max_wait_cycles";
  for (int kind = 0; kind < WINDOWS; kind++) line = {line, $sformatf(" %s=%0d", names[kind], window_wait[kind])};
  $display("%s", line);
  line = "RESULT: apb_windows values_checked";
  for (int kind = 0; kind < WINDOWS; kind++)
    line = {line, $sformatf(" %s=%0d/%0d", names[kind], value_checks[kind], reads[kind])};
  $display("%s", line);
  $display("RESULT: apb_windows registered_meanwhile=%0d wait_after_cut=%0d", delta[EV_REG_DONE],
           apb.max_wait_after_cut);
endtask

// APB RESET CUTTING RAM WINDOW ACCESSES

// i_presetn cuts an access to each RAM window short, in the first or second
// cycle of its access phase and for one or two cycles, and a read of each
// window starts in the first cycle after it. The cut access is a write for
// LLID_CFG, which still takes effect. Polling stops for each set of cuts, but
// the bursts that it granted, downstream frames and discovery keep the units'
// RAM ports busy meanwhile.
task automatic test_apb_cut();
  bit done, error, checked;
  int llids[$], llid, cuts, value_checks, worst;
  logic [15:0] base[WINDOWS] = '{A_LLID_CFG, A_LLID_REPORT, A_RTT, A_ONU_MAC_LO, A_ONU_MAC_HI, A_LAST_SEEN, A_LLID_STATE};
  logic [31:0] value;
  longint start;
  counters_t first_counts, last_counts, delta;
  set_limit(2_000_000);
  cfg_disc_period = 20_000;
  start_up(400_000);
  poll_on = 1'b1;
  src.gap_max = 4;
  src.gap_permille = 100;
  bring_up(3, 2, 1000, 19_000, 800, 1_000_000, done);
  read_counters(first_counts);
  traffic_round(20, 200);
  wait_cycles(20_000);

  for (int kind = 0; kind < WINDOWS; kind++) begin
    poll_on = 1'b1;
    traffic_round(2, 20, 1'b1);
    wait_cycles(rng.range(500, 1500));
    poll_on = 1'b0;
    wait (!poll_busy);
    void'(registered_llids(llids));
    for (int other = 0; other < WINDOWS; other++)
      for (int delay = 0; delay < 2; delay++)
        for (int length = 1; length <= 2; length++) begin
          llid = llids[rng.range(0, llids.size() - 1)];
          wait_cycles(rng.range(0, 3));
          if (kind == 0) begin
            llid_cfg_written[llid] = 32'(rng.next());
            apb.start_access(1'b1, base[kind] + 16'(4 * llid), llid_cfg_written[llid]);
          end else begin
            apb.start_read(base[kind] + 16'(4 * llid));
          end
          repeat (delay) @(posedge clk);
          presetn <= 1'b0;
          repeat (length) @(posedge clk);
          presetn <= 1'b1;
          start = cycle;
          apb.restart(1'b0, base[other] + 16'(4 * llid), 32'h0, 4'h0, value, error);
          cuts++;
          if (apb.last_wait > worst) worst = apb.last_wait;
          check(!error, $sformatf("PSLVERR on 0x%04h right after a cut access to 0x%04h", base[other], base[kind]));
          check(apb.last_wait <= HOST_WAIT_MAX,
                $sformatf("read of 0x%04h after a cut access to 0x%04h waited %0d cycles", base[other], base[kind],
                          apb.last_wait));
          check_window_value(other, llid, value, start, checked);
          value_checks += checked;
        end
  end

  poll_on = 1'b1;
  wait_upstream(400_000, done);
  check(done, "upstream traffic did not complete across the cuts");
  drain(100_000);
  poll_on = 1'b0;
  wait_cycles(20_000);
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check(sb.ds_outstanding() == 0 && sb.ds_matched > 0, "downstream frames outstanding");
  check(value_checks >= cuts / 2, $sformatf("only %0d of %0d reads after a cut had a known value", value_checks, cuts));
  check_ownership(2);
  check_clean(delta);
  $display("RESULT: apb_cut cuts=%0d values_checked=%0d max_wait_after_cut=%0d", cuts, value_checks, worst);
endtask

// LOCALTIME WRAP

// localTime starts 200,000 TQ short of 2^32. Two ONUs register and carry
// traffic towards the wrap. Discovery opens 11,825 TQ before it, so the
// discovery window spans the wrap, and a third ONU at 20 km sends its
// REGISTER_REQ before the wrap that arrives after it. The REPORTs of the other
// 20 km ONU just after the window are timed across the wrap as well.
task automatic test_wrap();
  bit done;
  real rtt_worst, clock_worst, clock_spread;
  int unsigned open_at;
  int gates_before;
  counters_t counts;
  set_limit(1_500_000);
  cfg_disc_period = 20_000;
  pma.strict_time = 1'b1;
  start_up(400_000, 32'hFFFC_F2C0);
  poll_on = 1'b1;
  poll_max_tq = 2000;
  src.gap_max = 8;
  src.gap_permille = 200;
  bring_up(2, 1, 3000, 20_000, 1000, 150_000, done);
  apb.write(A_CTRL, 32'h0);
  apb.write(A_DISC_LEN, 2000);
  open_at = 32'h0 - 32'd11_825;
  check($signed(local_tq() - open_at) < -20_000,
        $sformatf("registration ended at localTime 0x%08h, too close to the wrap", local_tq()));
  void'(pma.add_onu(20_000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000));
  traffic_round(30, 200);

  // Grants to the 20 km ONU are placed over 13,000 TQ ahead, so the host stops
  // granting 16,000 TQ before discovery opens and the window lands on time
  while ($signed(local_tq() - (open_at - 16_000)) < 0) wait_cycles(4);
  poll_on = 1'b0;
  while ($signed(local_tq() - open_at) < 0) wait_cycles(4);
  gates_before = pma.gates_disc;
  apb.write(A_CTRL, 32'h1);
  wait (pma.gates_disc > gates_before);
  apb.write(A_CTRL, 32'h0);
  poll_on = 1'b1;
  check($signed(pma.disc_start - open_at) >= 625 && $signed(pma.disc_start - open_at) <= 2000,
        $sformatf("discovery window placed at 0x%08h, not just after 0x%08h", pma.disc_start, open_at));
  wait_both_registered(1, 200_000, done);
  check(done, "the third ONU did not register across the wrap");
  traffic_round(5, 50);
  wait_upstream(400_000, done);
  check(done, $sformatf("upstream not delivered across the wrap: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  drain(100_000);
  wait_cycles(5000);

  read_counters(counts);
  print_counters("counters", counts);
  check(pma.grants_across_wrap > 0, "no grant or discovery window spanned the wrap");
  check(pma.rtt_across_wrap >= 2, $sformatf("%0d bursts timed across the wrap, expected the REGISTER_REQ and a REPORT",
                                            pma.rtt_across_wrap));
  check_rtt(1, rtt_worst);
  check_onu_clocks(1'b1, clock_worst, clock_spread);
  check_ownership(1);
  check(counts[EV_REG_DONE] == 3 && counts[EV_DEREG] == 0,
        $sformatf("REG_DONE %0d and DEREG %0d, expected 3 and 0", counts[EV_REG_DONE], counts[EV_DEREG]));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(sb.ds_outstanding() == 0 && sb.ds_matched > 0, "downstream frames outstanding");
  poll_on = 1'b0;
  check_clean(counts);
  $display("RESULT: wrap grants_across=%0d bursts_across=%0d rtt_across=%0d rtt_worst_error_tq=%0.3f timestamp_worst_error_tq=%0.3f onu_clock_worst_error_tq=%0.3f",
           pma.grants_across_wrap, pma.bursts_across_wrap, pma.rtt_across_wrap, rtt_worst, pma.ts_error_worst,
           clock_worst);
endtask

// IDLE SCHEDULE

// localTime is moved to 2.5e9 TQ (40 s) with nothing placed yet, as after a
// long idle period with discovery off. Enabling discovery must place the first
// window GATE_LEAD and the 200 TQ queue bound after the request, not where a
// stale schedule pointer would put it.
task automatic test_idle_schedule();
  bit done;
  logic [31:0] value;
  int unsigned enabled_at;
  int gates_before, offset, waited;
  real rtt_worst, clock_worst, clock_spread;
  counters_t counts;
  set_limit(600_000);
  cfg_disc_period = 20_000;
  pma.strict_time = 1'b1;
  start_up(100_000, 32'd2_500_000_000);
  apb.read(A_LOCAL_TIME, value);
  check($signed(value - local_tq()) >= -4 && $signed(value - local_tq()) <= 4,
        $sformatf("LOCAL_TIME %0d, testbench %0d", value, local_tq()));
  void'(pma.add_onu(8000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000));
  gates_before = pma.gates_disc;
  enabled_at = local_tq();
  apb.write(A_CTRL, 32'h1);
  waited = 0;
  while (pma.gates_disc == gates_before && waited < 50_000) begin
    wait_cycles(10);
    waited += 10;
  end
  check(pma.gates_disc > gates_before, "no discovery GATE within 50,000 cycles of DISC_EN");
  offset = int'(pma.disc_start - enabled_at);
  check(offset >= 625 && offset <= 625 + 200 + 200,
        $sformatf("first discovery window placed %0d TQ after DISC_EN, expected GATE_LEAD plus 200 and a little", offset));

  poll_on = 1'b1;
  wait_both_registered(1, 300_000, done);
  check(done, "the ONU did not register after the idle period");
  traffic_round(5, 20);
  wait_upstream(200_000, done);
  check(done, "upstream traffic not delivered after the idle period");
  drain(50_000);
  read_counters(counts);
  print_counters("counters", counts);
  check_rtt(1, rtt_worst);
  check_onu_clocks(1'b1, clock_worst, clock_spread);
  check_ownership(1);
  poll_on = 1'b0;
  check_clean(counts);
  $display("RESULT: idle_schedule start_tq=2500000000 first_window_offset_tq=%0d rtt_worst_error_tq=%0.3f onu_clock_worst_error_tq=%0.3f",
           offset, rtt_worst, clock_worst);
endtask

// DISPATCH

task automatic run_test(string name);
  case (name)
    "ds_bcast": test_ds_bcast();
    "ds_errors": test_ds_errors();
    "ds_throughput": test_ds_throughput();
    "ds_rst_midframe": test_ds_rst_midframe();
    "register": test_register();
    "timestamp": begin
      pma.strict_time = 1'b1;
      test_register();
    end
    "traffic": test_traffic();
    "us_backpressure": test_us_backpressure();
    "rst_datapath": test_rst_datapath();
    "rst_apb": test_rst_apb();
    "dereg_inflight": test_dereg_inflight();
    "rtt_drift": test_rtt_drift();
    "scale": test_scale();
    "collision": test_collision(1'b0);
    "collision_in_burst": test_collision(1'b1);
    "deny": test_deny();
    "lost_dereg": test_lost_dereg();
    "apb_windows": test_apb_windows();
    "apb_cut": test_apb_cut();
    "wrap": test_wrap();
    "idle_schedule": test_idle_schedule();
    default: begin
      bit found;
      run_test_dba(name, found);
      if (!found) run_test_stats(name, found);
      if (!found) run_test_window(name, found);
      if (!found) run_test_1g(name, found);
      if (!found) run_test_codes(name, found);
      if (!found) run_test_disc_en(name, found);
      if (!found) run_test_disc(name, found);
      if (!found) run_test_limits(name, found);
`ifdef BAT_TB_1G_CTRL
      if (!found) run_test_1g_ctrl(name, found);
`endif
      if (!found) $fatal(1, "unknown test %s", name);
    end
  endcase
endtask
