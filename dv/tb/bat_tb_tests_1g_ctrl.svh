// CONTROL-PLANE TESTS OF MIXED-RATE UPSTREAM
`define BAT_TB_1G_CTRL

localparam int DEADLINE_SWEEP_TQ = 13_200;  // MPCP timeout rule: up to this far past ONU_TIMEOUT

int win_tol_tq = 2;
int rx_reset_lead_tq = 16;

// RATE SWITCH
// The receiver's rate output changes only in the cycle in which a receiver
// reset pulse rises, and holds 0 from reset to the first 1G window.
bit     rate_watch;
int     rate_switches;
int     rate_errors;
logic   rate_seen;
logic   rate_reset_seen;
logic   rate_in_reset;  // the previous edge sampled i_rst_n low

always @(posedge clk) begin
  rate_in_reset <= !rst_n;
  if (!rst_n) begin
    rate_seen <= 1'b0;
    rate_reset_seen <= 1'b0;
    if (rate_watch && rate_in_reset === 1'b1 && pma_rx_rate !== 1'b0) begin
      rate_errors++;
      $error("o_pma_rx_rate %b during i_rst_n", pma_rx_rate);
    end
  end else begin
    if (rate_watch && pma_rx_rate !== rate_seen) begin
      rate_switches++;
      if (!(pma_rx_reset === 1'b1 && rate_reset_seen === 1'b0)) begin
        rate_errors++;
        $error("o_pma_rx_rate went to %b in cycle %0d with no receiver reset pulse rising", pma_rx_rate, cycle);
      end
    end
    rate_seen <= pma_rx_rate;
    rate_reset_seen <= pma_rx_reset;
  end
end

// SIGNAL DETECT TAIL
// A 1G ONU's laser dims for its laser-off time after its last code-group, and
// the receiver's signal detect can stay high as long. With sd_tail_tq set,
// signal detect is held high that long after each 1G burst, past the window
// limit, while the line carries no code-groups.
// The hold is a bench flag ORed into the design's signal detect, and the
// fall is taken from the model's own output. A force on the net also reached
// the model's port under Verilator and kept its value after the release, so
// each release looked like another fall and the tails chained.
// The flag is set and cleared at the falling edge, clear of the design's
// sample of signal detect at the rising edge.
int     sd_tail_tq;
int     sd_tails;
longint sd_tail_until;
longint sd_tail_falls[$];  // cycle of each model fall that started a tail
longint sd_tail_ends[$];  // cycle in which each hold was cleared
logic   sd_model_seen;

always @(negedge clk) begin
  sd_model_seen <= pma_rx_sd_model;
  if (sd_tail_tq > 0 && sd_model_seen === 1'b1 && pma_rx_sd_model === 1'b0 && pma_rx_rate === 1'b1) begin
    sd_tail_until = cycle + longint'(sd_tail_tq) * 5 / 4;
    sd_tails++;
    sd_tail_falls.push_back(cycle);
    sd_hold <= 1'b1;
  end
  if (sd_tail_until > 0 && cycle >= sd_tail_until) begin
    sd_tail_until = 0;
    sd_tail_ends.push_back(cycle);
    sd_hold <= 1'b0;
  end
end

// localTime of a bench cycle in whole TQ, on the 32-bit wrap of the windows
function automatic int unsigned tq_of_cycle(longint at);
  return 32'((at - time_origin) * 4 / 5);
endfunction

// ARITHMETIC OF THE SPECIFICATION

function automatic int lead_tq();
  return rx_reset_lead_tq > win_tol_tq + 7 ? rx_reset_lead_tq : win_tol_tq + 7;
endfunction

function automatic int max_of(int a, int b);
  return a > b ? a : b;
endfunction

// Gap after a 10G window (G) and after a 1G window (G1)
function automatic int gap_after(bit is_1g);
  int gap;
  gap = max_of((is_1g ? cfg_laser_off_1g : cfg_laser_off) + cfg_guard, 2 * win_tol_tq);
  if (!is_1g && cfg_laser_on + cfg_sync_time < win_tol_tq + 4)
    gap = max_of(gap, win_tol_tq + 4 - cfg_laser_on - cfg_sync_time);
  return max_of(gap, lead_tq() + win_tol_tq + 7);
endfunction

function automatic int disc_grant_tq(bit is_1g);
  int need;
  need = is_1g ? cfg_laser_on_1g + cfg_sync_time_1g + 51 : cfg_laser_on + cfg_sync_time + 7;
  if (need > 65_535) need = 65_535;
  return max_of(cfg_disc_len, need);
endfunction

function automatic int ack_grant_tq(int ack_len, bit is_1g, bit fec);
  int need;
  need = is_1g ? cfg_laser_on_1g + cfg_sync_time_1g + (fec ? R1_FEC : R1_PLAIN) : cfg_laser_on + cfg_sync_time + 11;
  if (need > 65_535) need = 65_535;
  return max_of(ack_len, need);
endfunction

// Line bytes of an L-byte frame (FCS included) at 1.25 Gb/s with its gap
function automatic int line_bytes_1g(int len, bit fec);
  if (fec) return 22 + len + 16 * ((len + 7 + 238) / 239) + len % 2;
  return 20 + len + len % 2;
endfunction

// Upstream arrival of a logged grant: ONU start plus the LLID's RTT
function automatic int unsigned arrival_of(int llid, int index, int rtt);
  return pma.grant_log[llid][index].start + 32'(rtt);
endfunction

task automatic read_rtt(int llid, output int rtt);
  logic [31:0] value;
  apb.read(A_RTT + 16'(4 * llid), value);
  rtt = int'(value[15:0]);
endtask

// LLID_STATE of one link against the rate and FEC it registered with
task automatic check_llid_rate(int onu, int link, bit is_1g, bit fec, string what);
  logic [31:0] value;
  int llid;
  llid = bm_dpi_onu_link_llid(onu, link);
  if (llid < 0) begin
    check(1'b0, $sformatf("%s: ONU %0d link %0d holds no LLID", what, onu, link));
    return;
  end
  apb.read(A_LLID_STATE + 16'(4 * llid), value);
  check(value[1:0] == LLID_REGISTERED && value[LLID_STATE_1G] == is_1g && value[LLID_STATE_FEC] == fec,
        $sformatf("%s: LLID_STATE[%0d] = 0x%0h, expected REGISTERED with 1G %0b FEC %0b", what, llid, value, is_1g,
                  fec));
  check(bm_dpi_onu_link_fec(onu, link) == int'(fec),
        $sformatf("%s: ONU %0d link %0d sends with FEC %0d, the REGISTER asked %0b", what, onu, link,
                  bm_dpi_onu_link_fec(onu, link), fec));
endtask

// Host polls for every link that the model holds registered, with its rate,
// as wait_registered() sets them, for steps that leave some ONU waiting
function automatic void poll_registered();
  for (int k = 0; k < pma.onus; k++)
    for (int l = 0; l < 2; l++)
      if (bm_dpi_onu_link_state(k, l) == 2) begin
        int llid = bm_dpi_onu_link_llid(k, l);
        poll_llid[llid] = 1'b1;
        llid_1g[llid] = bm_dpi_onu_rate_1g(k) != 0;
        llid_fec[llid] = bm_dpi_onu_link_fec(k, l) != 0;
      end
endfunction

// Waits for a number of discovery GATEs more than the given count
task automatic wait_disc_gates(int after, int more, int limit_cycles);
  int waited = 0;
  while (pma.gates_disc < after + more && waited < limit_cycles) begin
    wait_cycles(500);
    waited += 500;
  end
  check(pma.gates_disc >= after + more,
        $sformatf("%0d discovery GATEs in %0d cycles, expected %0d", pma.gates_disc - after, limit_cycles, more));
endtask

// Each logged discovery GATE from first on: rate flag, sync time and grant
task automatic check_disc_gates(int first, int rate, output int count_10g, output int count_1g);
  bit is_1g, previous_1g;
  count_10g = 0;
  count_1g = 0;
  for (int i = first; i < pma.disc_log.size(); i++) begin
    is_1g = pma.disc_log[i].flags[4];
    case (rate)
      DISC_RATE_10G: check(!is_1g, $sformatf("discovery GATE %0d is for 1G ONUs with DISC_RATE 0", i));
      DISC_RATE_1G: check(is_1g, $sformatf("discovery GATE %0d is for 10G ONUs with DISC_RATE 1", i));
      default:
      if (i > first) check(is_1g != previous_1g, $sformatf("discovery GATEs %0d and %0d for one rate with DISC_RATE 2",
                                                           i - 1, i));
    endcase
    check(pma.disc_log[i].flags[3] && pma.disc_log[i].flags[2:0] == 3'd1 && pma.disc_log[i].flags[7:5] == 3'd0,
          $sformatf("discovery GATE %0d flags 0x%02h", i, pma.disc_log[i].flags));
    check(pma.disc_log[i].sync_time == (is_1g ? cfg_sync_time_1g : cfg_sync_time),
          $sformatf("%s discovery GATE %0d carries sync time %0d", is_1g ? "1G" : "10G", i, pma.disc_log[i].sync_time));
    check(pma.disc_log[i].len == disc_grant_tq(is_1g),
          $sformatf("%s discovery grant %0d of %0d TQ, expected %0d", is_1g ? "1G" : "10G", i, pma.disc_log[i].len,
                    disc_grant_tq(is_1g)));
    count_1g += is_1g;
    count_10g += !is_1g;
    previous_1g = is_1g;
  end
endtask

// Upstream frames of the given bytes (FCS included) queued on one link
task automatic queue_frames(int onu, int link, int lengths[$]);
  foreach (lengths[i]) void'(bm_dpi_onu_enqueue(onu, link, bm_dpi_frame_new(lengths[i] - 4, longint'(rng.next()))));
endtask

// (a) ALLOCATION WITH BOTH RATES

// 32 backlogged ONUs of each rate share a 1 ms cycle. Every frame arrives once
// and in order per LLID, no two bursts overlap and both rates carry payload.
task automatic test_1g_mixed_dba();
  bit done;
  int count_10g, count_1g, passes, first_pass, served_10g, served_1g;
  longint from_fifths, to_fifths;
  logic [31:0] drops_start, drops_end;
  counters_t first_counts, last_counts, delta;
  set_limit(9_000_000);
  if (!$value$plusargs("onus_10g=%d", count_10g)) count_10g = 32;
  if (!$value$plusargs("onus_1g=%d", count_1g)) count_1g = 32;
  if (!$value$plusargs("passes=%d", passes)) passes = 8;
  cfg_disc_period = 60_000;
  cfg_disc_len = 20_000;
  rate_watch = 1'b1;
  dba_start(250_000, llid_cfg(1'b1, 8, 32767));
  bring_up_mixed(count_10g, count_1g, 1, 0, 20_000, 1000, 6_000_000, done);
  apb.write(A_CTRL, ctrl_value(1'b0));
  for (int llid = 0; llid < 256; llid++) backlog_frames[llid] = 40;
  start_backlog(5000);

  first_pass = current_pass() + 4;
  wait_fifths(boundary_fifths(first_pass) - dba_cycle * 5 / 2);
  from_fifths = boundary_fifths(first_pass) + longint'(earliest_arrival_tq()) * 5;
  to_fifths = from_fifths + longint'(passes) * dba_cycle * 5;
  pma.payload_from = line_bit(from_fifths);
  pma.payload_to = line_bit(to_fifths);
  read_counters(first_counts);
  apb.read(A_DBA_RPT_DROP, drops_start);
  wait_fifths(to_fifths + 2000 * 5);
  apb.read(A_DBA_RPT_DROP, drops_end);

  served_10g = 0;
  served_1g = 0;
  for (int k = 0; k < pma.onus; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0);
    if (llid < 0) continue;
    if (bm_dpi_onu_rate_1g(k)) served_1g += pma.payload_llid[llid] > 0;
    else served_10g += pma.payload_llid[llid] > 0;
    // No grant of a 1G LLID is shorter than its REPORT-only poll
    for (int i = 0; i < pma.grant_log[llid].size(); i++)
      if (bm_dpi_onu_rate_1g(k) && !pma.grant_log[llid][i].ack)
        check(pma.grant_log[llid][i].len >= host_grant_tq(llid, 0),
              $sformatf("1G LLID %0d granted %0d TQ, below T1(0) = %0d", llid, pma.grant_log[llid][i].len,
                        host_grant_tq(llid, 0)));
  end
  check(served_10g == count_10g && served_1g == count_1g,
        $sformatf("%0d of %0d 10G and %0d of %0d 1G backlogged ONUs carried payload", served_10g, count_10g, served_1g,
                  count_1g));
  check(drops_end == drops_start, $sformatf("%0d REPORTs dropped by the allocator", drops_end - drops_start));

  stop_backlog();
  wait_upstream(3_000_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost or out of order", sb.us_skipped));
  check(pma.overlaps == 0, $sformatf("%0d upstream arrivals overlapped", pma.overlaps));
  check(delta[EV_DEREG] == 0, $sformatf("%0d LLIDs deregistered", delta[EV_DEREG]));
  check(rate_errors == 0 && rate_switches > 2 * passes, $sformatf("%0d rate switches, %0d of them without a pulse",
                                                                  rate_switches, rate_errors));
  check_clean(delta);
  $display("RESULT: 1g_mixed_dba onus_10g=%0d onus_1g=%0d passes=%0d payload_bytes=%0d bursts=%0d bursts_1g=%0d rate_switches=%0d",
           count_10g, count_1g, passes, pma.payload_bytes, pma.payload_bursts, pma.bursts_1g, rate_switches);
endtask

// (b) DISCOVERY AT BOTH RATES

// One waiting ONU of each rate answers only windows of its own rate. The
// rate of each window follows DISC_RATE, written between windows, and each
// GATE carries its rate's flag, sync time and grant. Then pairs of ONUs of
// each rate collide in their first window and register later.
task automatic test_1g_disc();
  bit done;
  int ten, one, late_ten, fec_one, first, count_10g, count_1g, gates;
  int pair[4], llids[4];
  longint one_way;
  counters_t start_counts, counts, delta;
  set_limit(6_000_000);
  cfg_disc_period = 20_000;
  rate_watch = 1'b1;
  pma.log_grants = 1'b1;
  start_up(200_000);
  read_counters(start_counts);
  poll_on = 1'b1;

  // DISC_RATE 0: the 10G ONU registers, the 1G ONU stays silent
  ten = pma.add_onu(4000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000);
  one = pma.add_onu_1g(9000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000);
  first = pma.disc_log.size();
  gates = pma.gates_disc;
  cfg_disc_rate = DISC_RATE_10G;
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait_disc_gates(gates, 4, 400_000);
  check(bm_dpi_onu_link_state(ten, 0) == 2, "the 10G ONU did not register in 10G windows");
  poll_registered();
  check(bm_dpi_onu_count(one, ONU_DISC_SENT) == 0,
        $sformatf("the 1G ONU answered %0d 10G discovery windows", bm_dpi_onu_count(one, ONU_DISC_SENT)));
  check_disc_gates(first, DISC_RATE_10G, count_10g, count_1g);

  // DISC_RATE 1, written between windows: the 1G ONU registers, a new 10G ONU
  // stays silent. An ONU added after a GATE has left never sees it.
  gates = pma.gates_disc;
  while (pma.gates_disc == gates) wait_cycles(10);
  cfg_disc_rate = DISC_RATE_1G;
  apb.write(A_CTRL, ctrl_value(1'b1));
  late_ten = pma.add_onu(12_000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000);
  first = pma.disc_log.size();
  gates = pma.gates_disc;
  wait_disc_gates(gates, 4, 400_000);
  check(bm_dpi_onu_link_state(one, 0) == 2, "the 1G ONU did not register in 1G windows");
  poll_registered();
  check(bm_dpi_onu_count(late_ten, ONU_DISC_SENT) == 0,
        $sformatf("a 10G ONU answered %0d 1G discovery windows", bm_dpi_onu_count(late_ten, ONU_DISC_SENT)));
  check_disc_gates(first, DISC_RATE_1G, count_10g, count_1g);

  // DISC_RATE 2 after 1G windows: the first window is for 10G ONUs, and the
  // rates alternate. The late 10G ONU and a 1G ONU that is asked for FEC register.
  gates = pma.gates_disc;
  while (pma.gates_disc == gates) wait_cycles(10);
  cfg_fec_1g = 1'b1;
  cfg_disc_rate = DISC_RATE_BOTH;
  apb.write(A_CTRL, ctrl_value(1'b1));
  fec_one = pma.add_onu_1g(15_000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000,
                           1'b1);
  first = pma.disc_log.size();
  gates = pma.gates_disc;
  wait_disc_gates(gates, 6, 600_000);
  wait_both_registered(1, 400_000, done);
  check(done, "the ONUs did not all register with DISC_RATE 2");
  check_disc_gates(first, DISC_RATE_BOTH, count_10g, count_1g);
  check(first < pma.disc_log.size() && !pma.disc_log[first].flags[4],
        "the first window with DISC_RATE 2 after a 1G window is not for 10G ONUs");
  check(count_10g >= 3 && count_1g >= 3, $sformatf("%0d 10G and %0d 1G windows with DISC_RATE 2", count_10g, count_1g));
  check_llid_rate(ten, 0, 1'b0, 1'b0, "10G ONU");
  check_llid_rate(one, 0, 1'b1, 1'b0, "1G ONU registered without FEC_1G");
  check_llid_rate(late_ten, 0, 1'b0, 1'b0, "10G ONU registered with FEC_1G set");
  check_llid_rate(fec_one, 0, 1'b1, 1'b1, "1G ONU registered with FEC_1G set");
  for (int k = 0; k < pma.onus; k++)
    check(bm_dpi_onu_count(k, ONU_DISC_SENT) == 1,
          $sformatf("ONU %0d sent %0d REGISTER_REQs, expected registration in its first window of its rate", k,
                    bm_dpi_onu_count(k, ONU_DISC_SENT)));
  apb.write(A_CTRL, ctrl_value(1'b0));
  wait_cycles(30_000);
  read_counters(counts);
  counter_delta(counts, start_counts, delta);
  print_counters("rates", delta);
  check(delta[EV_REG_DONE] == 4 && delta[EV_DEREG] == 0 && delta[EV_COLLISION] == 0,
        $sformatf("REG_DONE %0d, DEREG %0d and COLLISION %0d, expected 4, 0 and 0", delta[EV_REG_DONE],
                  delta[EV_DEREG], delta[EV_COLLISION]));
  check_clean(delta);

  // COLLISIONS AT EACH RATE
  // Two ONUs of each rate at one distance, 101 line bits apart, both in the
  // first window of their rate, which fits a burst only at its start
  read_counters(start_counts);
  one_way = longint'(7000) * 165 * 3125 / 10000;
  for (int i = 0; i < 4; i++) begin
    if (i < 2) pair[i] = pma.add_onu(7000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000);
    else pair[i] = pma.add_onu_1g(7000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000);
    pma.set_fiber(pair[i], one_way + 101 * (i % 2), one_way + 101 * (i % 2));
  end
  cfg_disc_len = 0;
  apb.write(A_DISC_LEN, 0);
  first = pma.disc_log.size();
  gates = pma.gates_disc;
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait_disc_gates(gates, 2, 100_000);
  apb.write(A_DISC_LEN, 3000);
  cfg_disc_len = 3000;
  wait_cycles(30_000);
  read_counters(counts);
  counter_delta(counts, start_counts, delta);
  print_counters("first window of each rate", delta);
  check(delta[EV_COLLISION] >= 2 && delta[EV_COLLISION] <= pma.disc_collisions,
        $sformatf("COLLISION %0d for the first windows of both rates, %0d overlaps in the model", delta[EV_COLLISION],
                  pma.disc_collisions));
  wait_both_registered(1, 1_500_000, done);
  check(done, "the colliding ONUs did not register in later windows");
  for (int i = 0; i < 4; i++) llids[i] = bm_dpi_onu_link_llid(pair[i], 0);
  check(llids[0] != llids[1] && llids[2] != llids[3], "two colliding ONUs registered on one LLID");
  for (int i = 0; i < 4; i++) check_llid_rate(pair[i], 0, i >= 2, i >= 2 && cfg_fec_1g, "ONU after a collision");
  apb.write(A_CTRL, ctrl_value(1'b0));
  wait_cycles(20_000);
  read_counters(counts);
  counter_delta(counts, start_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_REG_DONE] == 4 && delta[EV_DEREG] == 0, $sformatf("REG_DONE %0d and DEREG %0d, expected 4 and 0",
                                                                 delta[EV_REG_DONE], delta[EV_DEREG]));
  check(rate_errors == 0, $sformatf("%0d rate switches without a pulse", rate_errors));
  check_ownership(1);
  poll_on = 1'b0;
  $display("RESULT: 1g_disc discovery_windows=%0d discovery_bursts=%0d overlaps=%0d collisions=%0d rate_switches=%0d",
           pma.gates_disc, pma.bursts_disc, pma.disc_collisions, delta[EV_COLLISION], rate_switches);
endtask

// Every LLID taken by 127 10G ONUs and one 1G ONU with two links each, then
// one more ONU of each rate is denied in the windows of its rate
task automatic test_1g_disc_deny();
  bit done;
  bit [255:0] bitmap;
  int late_10g, late_1g, waited;
  counters_t counts;
  set_limit(5_000_000);
  cfg_disc_period = 40_000;
  cfg_disc_len = 20_000;
  rate_watch = 1'b1;
  start_up(60_000_000);
  bring_up_mixed(127, 1, 2, 0, 20_000, 1000, 3_500_000, done);
  registered_bitmap(bitmap);
  check(&bitmap, "not every LLID is REGISTERED");
  late_10g = pma.add_onu(10_000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000);
  late_1g = pma.add_onu_1g(11_000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000);
  waited = 0;
  while ((bm_dpi_onu_count(late_10g, ONU_DENY_RX) < 1 || bm_dpi_onu_count(late_1g, ONU_DENY_RX) < 1) &&
         waited < 600_000) begin
    wait_cycles(1000);
    waited += 1000;
  end
  apb.write(A_CTRL, ctrl_value(1'b0));
  wait_cycles(30_000);
  read_counters(counts);
  print_counters("counters", counts);
  check(bm_dpi_onu_count(late_10g, ONU_DENY_RX) >= 1 && bm_dpi_onu_count(late_1g, ONU_DENY_RX) >= 1,
        $sformatf("the late 10G ONU received %0d denials and the late 1G ONU %0d",
                  bm_dpi_onu_count(late_10g, ONU_DENY_RX), bm_dpi_onu_count(late_1g, ONU_DENY_RX)));
  check(counts[EV_DENY] == pma.registers_deny && counts[EV_DENY] >= 2,
        $sformatf("DENY %0d for %0d REGISTERs with the deny flag", counts[EV_DENY], pma.registers_deny));
  check(bm_dpi_onu_link_state(late_10g, 0) == 0 && bm_dpi_onu_link_state(late_1g, 0) == 0,
        "a denied ONU holds an LLID");
  check(counts[EV_REG_DONE] == 256 && counts[EV_DEREG] == 0,
        $sformatf("REG_DONE %0d and DEREG %0d, expected 256 and 0", counts[EV_REG_DONE], counts[EV_DEREG]));
  for (int l = 0; l < 2; l++) check_llid_rate(127, l, 1'b1, 1'b0, "1G ONU of the full table");
  check(rate_errors == 0, $sformatf("%0d rate switches without a pulse", rate_errors));
  check_ownership(2);
  check_clean(counts);
  $display("RESULT: 1g_disc_deny denied=%0d discovery_windows=%0d", counts[EV_DENY], pma.gates_disc);
endtask

// (c) REGISTER_ACK GRANTS

// A 10G ONU registers with SYNC_TIME 200 and ACK_LEN 100. A 1G ONU with FEC
// keeps the schedule full of host windows that end in a 2,000-byte FEC frame
// and minimum frames, and a second 1G ONU registers with FEC behind them: its
// REGISTER_ACK window follows one of those windows at the least gap, and the
// ACK, which waits behind that window's frames in the 1G path, still counts.
task automatic test_1g_ack();
  bit done;
  int ten, busy_onu, late_onu, busy_llid, late_llid, line, ack_index, rtt_busy, rtt_late, before_index, gap;
  int frame_lengths[$];
  int granted, base;
  int unsigned ack_at, end_before;
  logic [31:0] ack_len;
  counters_t start_counts, counts, delta;
  set_limit(4_000_000);
  cfg_disc_period = 40_000;
  cfg_sync_time = 200;
  rate_watch = 1'b1;
  pma.log_grants = 1'b1;
  start_up(400_000);
  apb.write(A_ACK_LEN, 100);
  apb.read(A_ACK_LEN, ack_len);
  read_counters(start_counts);
  poll_on = 1'b1;

  // 10G at SYNC_TIME 200: the grant is LASER_ON + SYNC_TIME + 11
  ten = pma.add_onu(6000, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000);
  cfg_disc_rate = DISC_RATE_10G;
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait_both_registered(1, 600_000, done);
  check(done && bm_dpi_onu_count(ten, ONU_DISC_SENT) == 1, "the 10G ONU did not register in one discovery window");

  // The busy 1G ONU registers with FEC
  cfg_fec_1g = 1'b1;
  cfg_disc_rate = DISC_RATE_1G;
  busy_onu = pma.add_onu_1g(2000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000,
                            1'b1);
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait_both_registered(1, 800_000, done);
  check(done && bm_dpi_onu_count(busy_onu, ONU_DISC_SENT) == 1, "the busy 1G ONU did not register in one window");
  apb.write(A_CTRL, ctrl_value(1'b0));
  busy_llid = bm_dpi_onu_link_llid(busy_onu, 0);
  poll_llid[busy_llid] = 1'b0;
  wait_cycles(20_000);

  // Host windows each for one 2,000-byte frame and twelve 64-byte frames,
  // written while the FIFO has room, with discovery open for the late ONU.
  // Polls stop, so that only these windows can come before its
  // REGISTER_ACK window.
  poll_on = 1'b0;
  wait (!poll_busy);
  frame_lengths.push_back(2000);
  for (int i = 0; i < 12; i++) frame_lengths.push_back(64);
  line = 0;
  foreach (frame_lengths[i]) line += line_bytes_1g(frame_lengths[i], 1'b1);
  // The late ONU is near, so its REGISTER_ACK window is placed right after
  // the busy windows already placed. At most four busy grants are open at a
  // time, which keeps the schedule a few windows ahead.
  late_onu = pma.add_onu_1g(1000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000,
                            1'b1);
  apb.write(A_CTRL, ctrl_value(1'b1));
  granted = 0;
  base = pma.grant_log[busy_llid].size();
  for (int round = 0; round < 400 && bm_dpi_onu_link_state(late_onu, 0) != 2; round++) begin
    int used = 0;
    for (int g = base; g < pma.grant_log[busy_llid].size(); g++) used += pma.grant_log[busy_llid][g].used;
    if (granted - used < 4) begin
      queue_frames(busy_onu, 0, frame_lengths);
      host_grant(busy_llid, host_grant_tq(busy_llid, line));
      granted++;
    end
    wait_cycles(300);
  end
  wait_both_registered(1, 400_000, done);
  apb.write(A_CTRL, ctrl_value(1'b0));
  check(done, "the late 1G ONU did not register behind the busy windows");
  check(bm_dpi_onu_count(late_onu, ONU_DISC_SENT) == 1,
        $sformatf("the late 1G ONU sent %0d REGISTER_REQs, expected one", bm_dpi_onu_count(late_onu, ONU_DISC_SENT)));
  late_llid = bm_dpi_onu_link_llid(late_onu, 0);
  poll_on = 1'b1;
  wait_upstream(600_000, done);
  check(done, "frames of the busy ONU not delivered");

  // ACK grant lengths of each rate
  for (int k = 0; k < pma.onus; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0);
    bit is_1g = bm_dpi_onu_rate_1g(k) != 0;
    bit fec = bm_dpi_onu_link_fec(k, 0) != 0;
    if (llid < 0) continue;
    for (int g = 0; g < pma.grant_log[llid].size(); g++)
      if (pma.grant_log[llid][g].ack)
        check(pma.grant_log[llid][g].len == ack_grant_tq(int'(ack_len[15:0]), is_1g, fec),
              $sformatf("REGISTER_ACK grant of LLID %0d: %0d TQ, expected %0d", llid, pma.grant_log[llid][g].len,
                        ack_grant_tq(int'(ack_len[15:0]), is_1g, fec)));
  end

  // The late ONU's ACK window against the busy window before it
  read_rtt(busy_llid, rtt_busy);
  read_rtt(late_llid, rtt_late);
  ack_index = -1;
  for (int g = 0; g < pma.grant_log[late_llid].size(); g++)
    if (pma.grant_log[late_llid][g].ack) ack_index = g;
  before_index = -1;
  gap = -1;
  if (ack_index >= 0) begin
    ack_at = arrival_of(late_llid, ack_index, rtt_late);
    for (int g = 0; g < pma.grant_log[busy_llid].size(); g++) begin
      int unsigned stop = arrival_of(busy_llid, g, rtt_busy) + 32'(pma.grant_log[busy_llid][g].len);
      if ($signed(stop - ack_at) <= 0 && (before_index < 0 || $signed(stop - end_before) > 0)) begin
        before_index = g;
        end_before = stop;
      end
    end
    if (before_index >= 0) gap = int'($signed(ack_at - end_before));
  end
  // The RTT registers are read after the run and can each differ by 1 TQ
  // from the RTT that placed the window, so the gap is known to 2 TQ
  check(ack_index >= 0 && before_index >= 0, "no REGISTER_ACK window of the late ONU behind a busy window");
  check(gap >= gap_after(1'b1) - 2 && gap <= gap_after(1'b1) + 2 && pma.grant_log[busy_llid][before_index].used &&
            pma.grant_log[busy_llid][before_index].frames == frame_lengths.size(),
        $sformatf("the REGISTER_ACK window is %0d TQ after a window of %0d frames, expected G1 = %0d after %0d frames",
                  gap, before_index >= 0 ? pma.grant_log[busy_llid][before_index].frames : -1, gap_after(1'b1),
                  frame_lengths.size()));
  for (int k = 0; k < pma.onus; k++) begin
    int llid = bm_dpi_onu_link_llid(k, 0);
    int unused = 0;
    logic [31:0] missed;
    if (llid < 0) continue;
    foreach (pma.grant_log[llid][g]) unused += !pma.grant_log[llid][g].used;
    apb.read(A_MIB + 16'(128 * llid + 4 * MIB_BURST_MISSED), missed);
    $display("RESULT: 1g_ack onu=%0d llid=%0d windows=%0d without_burst=%0d burst_missed=%0d", k, llid,
             pma.grant_log[llid].size(), unused, missed);
  end

  wait_cycles(20_000);
  read_counters(counts);
  counter_delta(counts, start_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_REG_DONE] == 3 && delta[EV_DEREG] == 0, $sformatf("REG_DONE %0d and DEREG %0d, expected 3 and 0",
                                                                   delta[EV_REG_DONE], delta[EV_DEREG]));
  check_llid_rate(late_onu, 0, 1'b1, 1'b1, "late 1G ONU");
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(rate_errors == 0, $sformatf("%0d rate switches without a pulse", rate_errors));
  check_ownership(1);
  check_clean(delta);
  poll_on = 1'b0;
  $display("RESULT: 1g_ack ack_gap_tq=%0d g1_tq=%0d busy_windows=%0d", gap, gap_after(1'b1),
           pma.grant_log[busy_llid].size());
endtask

// (d) GAPS BETWEEN RATES

// Host windows alternate between a 10G and a 1G LLID, written faster than
// the schedule drains, so each follows the one before at the least gap of
// that one's rate. With +overheads=max the 1G overheads and WIN_TOL are at
// their largest and the 1G laser-off time sets G1 apart from G.
task automatic test_1g_gap();
  bit done, max_overheads;
  int ten, one, llids[2], rtts[2], windows, exact, frames;
  int unsigned starts[$], stops[$];
  bit rates[$];
  int order[$];
  counters_t start_counts, counts, delta;
  max_overheads = $test$plusargs("overheads=max");
  set_limit(max_overheads ? 9_000_000 : 3_000_000);
  cfg_disc_period = max_overheads ? 200_000 : 40_000;
  if (max_overheads) begin
    cfg_laser_on_1g = 16_383;
    cfg_sync_time_1g = 16_383;
    cfg_laser_off_1g = 600;
  end
  rate_watch = 1'b1;
  pma.log_grants = 1'b1;
  start_up(max_overheads ? 2_000_000 : 400_000);
  if (max_overheads) begin
    win_tol_tq = 255;
    apb.write(A_WIN_TOL, win_tol_tq);
    pma.olt_win_tol = win_tol_tq;
  end
  poll_on = 1'b1;
  // Both at 5 km, so that the earliest start of either is near the other's
  bring_up_mixed(1, 1, 1, 5000, 5000, 1000, max_overheads ? 5_000_000 : 1_000_000, done);
  apb.write(A_CTRL, ctrl_value(1'b0));
  ten = 0;
  one = 1;
  llids[0] = bm_dpi_onu_link_llid(ten, 0);
  llids[1] = bm_dpi_onu_link_llid(one, 0);
  poll_llid[llids[0]] = 1'b0;
  poll_llid[llids[1]] = 1'b0;
  poll_on = 1'b0;
  wait (!poll_busy);
  wait_cycles(max_overheads ? 100_000 : 30_000);
  read_rtt(llids[0], rtts[0]);
  read_rtt(llids[1], rtts[1]);
  read_counters(start_counts);
  for (int r = 0; r < 2; r++) pma.grant_log[llids[r]].delete();

  // Eight windows of each rate in turn, each for a few frames. Signal detect
  // stays high after each 1G burst to half the gap G1, which is past its limit
  // and before the next window's earliest arrival.
  sd_tail_tq = gap_after(1'b1) / 2;
  check(sd_tail_tq > win_tol_tq && gap_after(1'b1) - sd_tail_tq > win_tol_tq,
        $sformatf("signal detect tail of %0d TQ is not between the limit and the next arrival", sd_tail_tq));
  windows = max_overheads ? 6 : 8;
  for (int w = 0; w < 2 * windows; w++) begin
    int lengths[$];
    int bytes = 0;
    int r = w % 2;
    frames = 1 + w % 4;
    for (int f = 0; f < frames; f++) lengths.push_back(64 + 300 * f);
    queue_frames(r ? one : ten, 0, lengths);
    foreach (lengths[i]) bytes += r ? line_bytes_1g(lengths[i], 1'b0) : lengths[i] + 20;
    host_grant(llids[r], host_grant_tq(llids[r], bytes));
  end
  wait_upstream(max_overheads ? 3_000_000 : 1_000_000, done);
  check(done, $sformatf("upstream not delivered: %0d queued at the ONUs, %0d in flight", onu_queued(),
                        sb.us_outstanding()));
  wait_cycles(20_000);
  sd_tail_tq = 0;
  check(sd_tails == windows, $sformatf("signal detect held past %0d falls for %0d 1G bursts", sd_tails, windows));
  check(sd_tail_ends.size() == sd_tails && !sd_hold,
        $sformatf("%0d of %0d signal detect tails ended", sd_tail_ends.size(), sd_tails));

  // Windows in arrival order, each against the one before it
  for (int r = 0; r < 2; r++)
    for (int g = 0; g < pma.grant_log[llids[r]].size(); g++) begin
      int unsigned at = arrival_of(llids[r], g, rtts[r]);
      int position = starts.size();
      while (position > 0 && $signed(starts[position-1] - at) > 0) position--;
      starts.insert(position, at);
      stops.insert(position, at + 32'(pma.grant_log[llids[r]][g].len));
      rates.insert(position, r);
    end
  check(starts.size() == 2 * windows, $sformatf("%0d windows logged for %0d host grants", starts.size(), 2 * windows));
  // One tail per 1G burst, started by a fall inside the burst's window and
  // over before the next window's earliest arrival (its start less WIN_TOL).
  // The fall is allowed 2 TQ past the limit because the model gives signal
  // detect per cycle of 1.25 TQ, and the hold's end is taken one cycle late,
  // at the design's first sample of the low level.
  for (int i = 0; i < starts.size(); i++) begin
    int in_window = 0;
    if (rates[i] != 1) continue;
    for (int t = 0; t < sd_tail_falls.size() && t < sd_tail_ends.size(); t++) begin
      int unsigned fall = tq_of_cycle(sd_tail_falls[t]);
      int unsigned stop = tq_of_cycle(sd_tail_ends[t] + 1);
      if ($signed(fall - starts[i]) < -win_tol_tq || $signed(fall - stops[i]) > win_tol_tq + 2) continue;
      in_window++;
      if (i + 1 < starts.size())
        check($signed(stop - starts[i+1]) < -win_tol_tq,
              $sformatf("signal detect tail after the 1G window at %0d TQ ends at %0d TQ, not before %0d TQ",
                        starts[i], stop, starts[i+1] - 32'(win_tol_tq)));
    end
    check(in_window == 1, $sformatf("%0d signal detect tails for the 1G window at %0d TQ", in_window, starts[i]));
  end

  exact = 0;
  for (int i = 1; i < starts.size(); i++) begin
    int gap = int'($signed(starts[i] - stops[i-1]));
    check(gap >= gap_after(rates[i-1]), $sformatf("a %s window follows a %s window by %0d TQ, less than its gap %0d",
                                                  rates[i] ? "1G" : "10G", rates[i-1] ? "1G" : "10G", gap,
                                                  gap_after(rates[i-1])));
    exact += gap == gap_after(rates[i-1]);
  end
  check(exact >= starts.size() - 3, $sformatf("only %0d of %0d windows at the least gap", exact, starts.size() - 1));

  read_counters(counts);
  counter_delta(counts, start_counts, delta);
  print_counters("counters", delta);
  for (int r = 0; r < 2; r++) begin
    logic [31:0] frames_word, fcs_word;
    apb.read(A_MIB + 16'(128 * llids[r] + 4 * MIB_US_FRAMES), frames_word);
    apb.read(A_MIB + 16'(128 * llids[r] + 4 * MIB_US_FCS_DROP), fcs_word);
    $display("RESULT: 1g_gap %s llid=%0d us_frames=%0d us_fcs_drop=%0d", r ? "1G" : "10G", llids[r], frames_word,
             fcs_word);
  end
  check(delta[EV_BURST_OK] == 2 * windows && delta[EV_BURST_MISSED] == 0 && delta[EV_BURST_UNEXPECTED] == 0,
        $sformatf("BURST_OK %0d, BURST_MISSED %0d and BURST_UNEXPECTED %0d for %0d windows", delta[EV_BURST_OK],
                  delta[EV_BURST_MISSED], delta[EV_BURST_UNEXPECTED], 2 * windows));
  check(pma.overlaps == 0, $sformatf("%0d upstream arrivals overlapped", pma.overlaps));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(rate_errors == 0 && rate_switches >= 2 * windows - 1,
        $sformatf("%0d rate switches for %0d alternating windows, %0d without a pulse", rate_switches, 2 * windows,
                  rate_errors));
  check_clean(delta);
  $display("RESULT: 1g_gap overheads=%s g_tq=%0d g1_tq=%0d windows=%0d at_least_gap=%0d sd_tails=%0d",
           max_overheads ? "max" : "reset", gap_after(1'b0), gap_after(1'b1), starts.size(), exact, sd_tails);
endtask

// (e) DEREGISTRATION OF 1G LLIDS

// A 1G LLID is deregistered behind its host grant, with its GATE on the line
// and with its burst on the fiber. Then a 1G ONU that gets no more grants is
// deregistered by the MPCP timeout.
task automatic test_1g_dereg();
  bit done;
  logic [31:0] value;
  int llids[3], quiet, quiet_llid;
  logic [15:0] seen_unit;
  logic [31:0] missed_before, missed_after, dereg_before, dereg_after;
  longint last_heard, dereg_cycle, age_tq;
  counters_t first_counts, last_counts, delta;
  set_limit(3_000_000);
  cfg_disc_period = 30_000;
  rate_watch = 1'b1;
  start_up_1g(80_000);
  poll_on = 1'b1;
  bring_up_1g(4, 1, 10_000, 16_000, 700, 1_200_000, done);
  apb.write(A_CTRL, ctrl_value(1'b0));
  quiet = 3;
  quiet_llid = bm_dpi_onu_link_llid(quiet, 0);
  for (int k = 0; k < 3; k++) begin
    llids[k] = bm_dpi_onu_link_llid(k, 0);
    poll_llid[llids[k]] = 1'b0;
  end
  wait (!poll_busy);
  wait_cycles(20_000);
  read_counters(first_counts);
  // Frames only behind the three grants in flight; the fourth ONU is polled
  // and sends its REPORTs alone
  for (int k = 0; k < 3; k++)
    for (int i = 0; i < 3; i++) void'(bm_dpi_onu_enqueue(k, 0, random_frame()));

  host_grant(llids[0], 3000);
  apb.write(A_DEREG, llids[0]);
  pma.gate_seen[llids[1]] = 1'b0;
  host_grant(llids[1], 3000);
  wait (pma.gate_seen[llids[1]]);
  apb.write(A_DEREG, llids[1]);
  apb.read(A_MIB + 16'(128 * llids[2] + 4 * MIB_BURST_MISSED), missed_before);
  apb.read(A_MIB + 16'(128 * llids[2] + 4 * MIB_BURST_DEREG), dereg_before);
  pma.llid_burst_cycle[llids[2]] = 0;
  host_grant(llids[2], 3000);
  wait (pma.llid_burst_cycle[llids[2]] != 0);
  apb.write(A_DEREG, llids[2]);
  wait_cycles(30_000);
  void'(sb.us_settle());
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("deregistered in flight", delta);
  for (int k = 0; k < 3; k++) begin
    apb.read(A_LLID_STATE + 16'(4 * llids[k]), value);
    check(value[1:0] == LLID_QUARANTINE && value[LLID_STATE_1G],
          $sformatf("LLID_STATE[%0d] = 0x%0h after DEREG, expected QUARANTINE with the 1G bit", llids[k], value));
    check(pma.reg_llid[llids[k]] == 8'h02, $sformatf("no deregister REGISTER for LLID %0d", llids[k]));
    check(bm_dpi_onu_link_state(k, 0) == 0, $sformatf("1G ONU %0d still registered after DEREG", k));
  end
  check(delta[EV_DEREG] == 3, $sformatf("DEREG %0d, expected 3", delta[EV_DEREG]));
  check(delta[EV_DS_GATE_CANCEL] + delta[EV_BURST_MISSED] + delta[EV_BURST_DEREG] == 3,
        $sformatf("GATE_CANCEL %0d, BURST_MISSED %0d and BURST_DEREG %0d for three grants in flight",
                  delta[EV_DS_GATE_CANCEL], delta[EV_BURST_MISSED], delta[EV_BURST_DEREG]));
  check(delta[EV_BURST_DEREG] >= 1, "the 1G burst already on the fiber was not discarded as BURST_DEREG");
  // That window had a burst, so it is not a missed window
  apb.read(A_MIB + 16'(128 * llids[2] + 4 * MIB_BURST_MISSED), missed_after);
  apb.read(A_MIB + 16'(128 * llids[2] + 4 * MIB_BURST_DEREG), dereg_after);
  check(dereg_after - dereg_before == 1 && missed_after == missed_before,
        $sformatf("LLID %0d, whose burst was on the fiber at DEREG: BURST_DEREG +%0d and BURST_MISSED +%0d, expected +1 and +0",
                  llids[2], dereg_after - dereg_before, missed_after - missed_before));
  check(delta[EV_US_FRAME] == 0, "a frame was delivered from a deregistered 1G LLID");

  // MPCP timeout: the last ONU is no longer polled. It is deregistered
  // between ONU_TIMEOUT and ONU_TIMEOUT + 13,200 TQ after its last MPCPDU,
  // which LAST_SEEN gives to its 4,096-TQ unit.
  check(quiet_llid >= 0, "the fourth 1G ONU holds no LLID, so its MPCP timeout cannot be tested");
  if (quiet_llid < 0) quiet_llid = 0;
  poll_llid[quiet_llid] = 1'b0;
  wait (!poll_busy);
  wait_cycles(5000);
  last_heard = pma.llid_burst_cycle[quiet_llid];
  apb.read(A_LAST_SEEN + 16'(4 * quiet_llid), value);
  seen_unit = value[15:0];
  check(seen_unit == 16'(local_tq() >> 12) || seen_unit == 16'((local_tq() >> 12) - 1) ||
            seen_unit == 16'((local_tq() >> 12) - 2),
        $sformatf("LAST_SEEN[%0d] unit %0d, localTime unit %0d after its last poll", quiet_llid, seen_unit,
                  local_tq() >> 12));
  dereg_cycle = -1;
  while (dereg_cycle < 0 && cycle - last_heard < (longint'(cfg_onu_timeout) + 3 * DEADLINE_SWEEP_TQ) * 5 / 4) begin
    apb.read(A_LLID_STATE + 16'(4 * quiet_llid), value);
    if (value[1:0] != LLID_REGISTERED) dereg_cycle = cycle;
    else wait_cycles(200);
  end
  check(dereg_cycle >= 0, $sformatf("silent 1G LLID %0d not deregistered", quiet_llid));
  // Age from the start of the LAST_SEEN unit: at least ONU_TIMEOUT, and at
  // most a unit, 13,200 TQ and the polling of LLID_STATE (200 cycles) more
  age_tq = (longint'(local_tq() - 32'(cycles_to_tq(cycle - dereg_cycle))) - longint'({seen_unit, 12'd0})) &
      ((longint'(1) << 28) - 1);
  check(age_tq >= cfg_onu_timeout && age_tq <= cfg_onu_timeout + 4096 + DEADLINE_SWEEP_TQ + 200,
        $sformatf("silent 1G LLID deregistered %0d TQ after the start of its LAST_SEEN unit, ONU_TIMEOUT %0d", age_tq,
                  cfg_onu_timeout));
  check(value[1:0] == LLID_QUARANTINE && value[LLID_STATE_1G], $sformatf("LLID_STATE[%0d] = 0x%0h after its timeout",
                                                                         quiet_llid, value));

  // They all register again, none on an LLID in quarantine
  apb.write(A_CTRL, ctrl_value(1'b1));
  poll_on = 1'b1;
  wait_both_registered(1, 800_000, done);
  check(done, "1G ONUs did not register again after DEREG");
  for (int k = 0; k < 4; k++)
    for (int j = 0; j < 3; j++)
      check(bm_dpi_onu_link_llid(k, 0) != llids[j],
            $sformatf("1G ONU %0d registered on LLID %0d inside its quarantine", k, llids[j]));
  apb.write(A_CTRL, ctrl_value(1'b0));
  read_counters(last_counts);
  counter_delta(last_counts, first_counts, delta);
  print_counters("counters", delta);
  check(delta[EV_DEREG] == 4, $sformatf("DEREG %0d, expected 4", delta[EV_DEREG]));
  check(rate_errors == 0, $sformatf("%0d rate switches without a pulse", rate_errors));
  check_ownership(1);
  poll_on = 1'b0;
  check_clean(delta, 1'b1);
  $display("RESULT: 1g_dereg gate_cancel=%0d burst_missed=%0d burst_dereg=%0d timeout_age_tq=%0d",
           delta[EV_DS_GATE_CANCEL], delta[EV_BURST_MISSED], delta[EV_BURST_DEREG], age_tq);
endtask

// (f) LOCALTIME WRAP

// 1G ONUs register and send just before the 2^32 wrap, and a third one
// registers in a discovery window that opens across it, so that grants,
// bursts and an RTT computation straddle the wrap.
task automatic test_1g_wrap();
  bit done;
  real rtt_worst, clock_worst, clock_spread;
  int unsigned open_at;
  int gates_before;
  counters_t counts;
  set_limit(2_000_000);
  cfg_disc_period = 20_000;
  rate_watch = 1'b1;
  cfg_disc_rate = DISC_RATE_1G;
  start_up(400_000, 32'hFFFC_F2C0);
  poll_on = 1'b1;
  poll_max_tq = 2000;
  src.gap_max = 8;
  src.gap_permille = 200;
  bring_up_1g(2, 1, 3000, 20_000, 1000, 200_000, done);
  apb.write(A_CTRL, ctrl_value(1'b0));
  apb.write(A_DISC_LEN, 2000);
  open_at = 32'h0 - 32'd11_825;
  check($signed(local_tq() - open_at) < -20_000,
        $sformatf("registration ended at localTime 0x%08h, too close to the wrap", local_tq()));
  void'(pma.add_onu_1g(20_000, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000));
  queue_upstream_1g(30);

  while ($signed(local_tq() - (open_at - 16_000)) < 0) wait_cycles(4);
  poll_on = 1'b0;
  while ($signed(local_tq() - open_at) < 0) wait_cycles(4);
  gates_before = pma.gates_disc;
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait (pma.gates_disc > gates_before);
  apb.write(A_CTRL, ctrl_value(1'b0));
  poll_on = 1'b1;
  wait_both_registered(1, 300_000, done);
  check(done, "the third 1G ONU did not register across the wrap");
  queue_upstream_1g(5);
  wait_upstream(600_000, done);
  check(done, $sformatf("1G upstream not delivered across the wrap: %0d queued at the ONUs, %0d in flight",
                        onu_queued(), sb.us_outstanding()));
  wait_cycles(5000);

  read_counters(counts);
  print_counters("counters", counts);
  check(pma.grants_across_wrap > 0, "no grant or discovery window spanned the wrap");
  check(pma.rtt_across_wrap >= 2, $sformatf("%0d 1G bursts timed across the wrap, expected the REGISTER_REQ and a REPORT",
                                            pma.rtt_across_wrap));
  check_rtt(1, rtt_worst);
  for (int k = 0; k < pma.onus; k++) check_llid_rate(k, 0, 1'b1, 1'b0, "1G ONU across the wrap");
  check_ownership(1);
  check(counts[EV_REG_DONE] == 3 && counts[EV_DEREG] == 0,
        $sformatf("REG_DONE %0d and DEREG %0d, expected 3 and 0", counts[EV_REG_DONE], counts[EV_DEREG]));
  check(sb.us_skipped == 0, $sformatf("%0d upstream frames lost", sb.us_skipped));
  check(rate_errors == 0, $sformatf("%0d rate switches without a pulse", rate_errors));
  poll_on = 1'b0;
  check_clean(counts);
  $display("RESULT: 1g_wrap grants_across=%0d bursts_across=%0d rtt_across=%0d rtt_worst_error_tq=%0.3f",
           pma.grants_across_wrap, pma.bursts_across_wrap, pma.rtt_across_wrap, rtt_worst);
endtask

// DISPATCH

task automatic run_test_1g_ctrl(string name, output bit found);
  found = 1'b1;
  case (name)
    "1g_mixed_dba": test_1g_mixed_dba();
    "1g_disc": test_1g_disc();
    "1g_disc_deny": test_1g_disc_deny();
    "1g_ack": test_1g_ack();
    "1g_gap": test_1g_gap();
    "1g_dereg": test_1g_dereg();
    "1g_wrap": test_1g_wrap();
    default: found = 1'b0;
  endcase
endtask
