// CODING FAULTS THAT MARK A FRAME BAD

// Per-link counters that a coding fault moves
localparam int CODE_LINK_COUNTERS = 3;
localparam int MPCP_BLOCKS = 10;  // a 64-byte MPCP frame from a block boundary

task automatic read_code_link(int llid, output longint values[CODE_LINK_COUNTERS]);
  int counters[CODE_LINK_COUNTERS] = '{LINK_US_CODE_DROP, LINK_US_FRAMES, LINK_MPCP_REPORT};
  logic [31:0] value;
  foreach (counters[k]) begin
    apb.read(A_MIB + 16'(128 * llid + 4 * counters[k]), value);
    values[k] = value;
  end
endtask

// One burst of link 0 of an ONU with its REPORT and client frames of the given
// lengths (FCS included), one of them or the REPORT damaged as kind says, or
// none with kind zero. The other frames are the controls and must be
// delivered as sent.
task automatic code_case(string name, int onu, int kind, int lengths[$], int target);
  bit is_1g = bm_dpi_onu_rate_1g(onu) != 0;
  int llid = bm_dpi_onu_link_llid(onu, 0);
  int failed_before = failures + sb.us_failures;
  int applied_before, dropped, delivered, reports;
  int ids[$];
  longint launched, waited, link_first[CODE_LINK_COUNTERS], link_last[CODE_LINK_COUNTERS];
  counters_t first_counts, last_counts, delta;
  counters_1g_t first_1g, last_1g, delta_1g;

  pma.clear_expect_1g();
  pma.mpcp_dropped = 0;
  pma.fault_target = target;
  if (is_1g) begin
    applied_before = pma.faults_1g_applied[kind];
    if (kind != F1G_NONE) pma.fault_1g_plan[llid].push_back(kind);
  end else begin
    applied_before = pma.blocks_applied[kind];
    if (kind != BLK_NONE) pma.block_plan[llid].push_back(kind);
  end
  read_counters(first_counts);
  read_counters_1g(first_1g);
  read_code_link(llid, link_first);

  foreach (lengths[i]) begin
    ids.push_back(bm_dpi_frame_new(lengths[i] - 4, longint'(rng.next())));
    void'(bm_dpi_onu_enqueue(onu, 0, ids[i]));
  end
  launched = pma.llid_burst_cycle[llid];
  host_grant(llid, host_grant_tq(llid, queued_units(llid, ids)));
  for (waited = 0; pma.llid_burst_cycle[llid] == launched && waited < 40_000; waited += 100) wait_cycles(100);
  check(pma.llid_burst_cycle[llid] != launched, $sformatf("%s: no burst for the host grant", name));

  // Every outcome is known 1,100 cycles after the burst's last code-group
  if (pma.llid_bursts[llid].size() > 0)
    while (cycle < pma.llid_bursts[llid][$].end_cycle + 1500) wait_cycles(100);
  for (waited = 0; sb.us_outstanding() > 0 && waited < 10_000; waited += 100) wait_cycles(100);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  read_code_link(llid, link_last);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);

  if (kind != 0)
    check((is_1g ? pma.faults_1g_applied[kind] : pma.blocks_applied[kind]) == applied_before + 1,
          $sformatf("%s: fault not applied", name));
  dropped = pma.expect_count[EV_US_CODE_DROP];
  reports = 1 - pma.mpcp_dropped;
  delivered = lengths.size() - (dropped - pma.mpcp_dropped);
  check(sb.us_outstanding() == 0, $sformatf("%s: %0d control frame(s) never delivered", name, sb.us_outstanding()));
  void'(sb.us_settle());
  check(delta[EV_US_CODE_DROP] == dropped,
        $sformatf("%s: US_CODE_DROP %0d, expected %0d", name, delta[EV_US_CODE_DROP], dropped));
  check(delta[EV_US_FRAME] == delivered,
        $sformatf("%s: US_FRAME %0d, expected %0d", name, delta[EV_US_FRAME], delivered));
  check(delta[EV_US_MPCP] == reports, $sformatf("%s: US_MPCP %0d, expected %0d", name, delta[EV_US_MPCP], reports));
  check(delta[EV_US_CRC8_DROP] == 0 && delta[EV_US_LLID_DROP] == 0 && delta[EV_US_FCS_DROP] == 0 &&
        delta[EV_US_FEC_MARKED] == 0 && delta[EV_US_MPCP_DROP] == 0 && delta[EV_US_OVERFLOW_DROP] == 0,
        $sformatf("%s: CRC8 %0d, LLID %0d, FCS %0d, FEC_MARKED %0d, MPCP_DROP %0d, OVERFLOW %0d, expected none", name,
                  delta[EV_US_CRC8_DROP], delta[EV_US_LLID_DROP], delta[EV_US_FCS_DROP], delta[EV_US_FEC_MARKED],
                  delta[EV_US_MPCP_DROP], delta[EV_US_OVERFLOW_DROP]));
  check(delta[EV_BURST_OK] == 1 && delta[EV_BURST_CUT] == 0 && delta[EV_BURST_MISSED] == 0 &&
        delta[EV_BURST_UNEXPECTED] == 0 && delta[EV_FEC_CW_FAIL] == 0,
        $sformatf("%s: BURST_OK %0d, CUT %0d, MISSED %0d, UNEXPECTED %0d, FEC_CW_FAIL %0d", name, delta[EV_BURST_OK],
                  delta[EV_BURST_CUT], delta[EV_BURST_MISSED], delta[EV_BURST_UNEXPECTED], delta[EV_FEC_CW_FAIL]));
  check(delta_1g[0] == pma.expect_code_err && delta_1g[1] == pma.expect_cw_corr &&
        delta_1g[2] == pma.expect_symbols && delta_1g[3] == 0 && delta_1g[4] == 0,
        $sformatf("%s: %s, expected US1G_CODE_ERR=%0d FEC1G_CW_CORR=%0d FEC1G_SYMBOLS=%0d", name,
                  counters_1g_text(delta_1g), pma.expect_code_err, pma.expect_cw_corr, pma.expect_symbols));
  check(link_last[0] - link_first[0] == dropped && link_last[1] - link_first[1] == delivered &&
        link_last[2] - link_first[2] == reports,
        $sformatf("%s: link %0d counts US_CODE_DROP %0d, US_FRAMES %0d, MPCP_REPORT %0d, expected %0d, %0d, %0d", name,
                  llid, link_last[0] - link_first[0], link_last[1] - link_first[1], link_last[2] - link_first[2],
                  dropped, delivered, reports));
  $display("RESULT: code_marks %s %s us_frame=%0d us_code_drop=%0d us_fcs_drop=%0d us_mpcp=%0d code_err=%0d", name,
           failures + sb.us_failures == failed_before ? "passed" : "FAILED", delta[EV_US_FRAME],
           delta[EV_US_CODE_DROP], delta[EV_US_FCS_DROP], delta[EV_US_MPCP], delta_1g[0]);
endtask

// A new ONU whose first REGISTER_REQ carries a /V/ or an error block. It is
// dropped, and the ONU registers with its next one.
task automatic disc_case(string name, bit is_1g, bit fec, int distance_m);
  int failed_before = failures + sb.us_failures;
  int onu, faulted_before;
  bit done;
  counters_t first_counts, last_counts, delta;
  counters_1g_t first_1g, last_1g, delta_1g;
  pma.clear_expect_1g();
  read_counters(first_counts);
  read_counters_1g(first_1g);
  faulted_before = pma.disc_faulted;
  pma.disc_fault = 1'b1;
  if (is_1g) begin
    onu = pma.add_onu_1g(distance_m, 1, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout, 1000,
                         fec);
    cfg_disc_rate = DISC_RATE_1G;
  end else begin
    onu = pma.add_onu(distance_m, 1, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, 1000);
    cfg_disc_rate = DISC_RATE_10G;
  end
  apb.write(A_CTRL, ctrl_value(1'b1));
  wait_both_registered(1, 300_000, done);
  apb.write(A_CTRL, 32'h0);
  wait_cycles(5000);
  read_counters(last_counts);
  read_counters_1g(last_1g);
  counter_delta(last_counts, first_counts, delta);
  delta_1g_of(last_1g, first_1g, delta_1g);

  check(done, $sformatf("%s: ONU not registered", name));
  check(pma.disc_faulted == faulted_before + 1, $sformatf("%s: fault not applied", name));
  check(bm_dpi_onu_count(onu, ONU_DISC_SENT) == 2,
        $sformatf("%s: ONU sent %0d REGISTER_REQs, expected 2", name, bm_dpi_onu_count(onu, ONU_DISC_SENT)));
  check(delta[EV_US_CODE_DROP] == pma.expect_count[EV_US_CODE_DROP],
        $sformatf("%s: US_CODE_DROP %0d, expected %0d", name, delta[EV_US_CODE_DROP], pma.expect_count[EV_US_CODE_DROP]));
  check(delta[EV_COLLISION] == pma.expect_count[EV_COLLISION],
        $sformatf("%s: COLLISION %0d, expected %0d", name, delta[EV_COLLISION], pma.expect_count[EV_COLLISION]));
  check(delta[EV_REG_DONE] == 1, $sformatf("%s: REG_DONE %0d, expected 1", name, delta[EV_REG_DONE]));
  check(delta[EV_US_CRC8_DROP] == 0 && delta[EV_US_LLID_DROP] == 0 && delta[EV_US_FCS_DROP] == 0 &&
        delta[EV_US_FEC_MARKED] == 0 && delta[EV_US_MPCP_DROP] == 0 && delta[EV_BURST_UNEXPECTED] == 0 &&
        delta[EV_FEC_CW_FAIL] == 0,
        $sformatf("%s: CRC8 %0d, LLID %0d, FCS %0d, FEC_MARKED %0d, MPCP_DROP %0d, UNEXPECTED %0d, FEC_CW_FAIL %0d", name,
                  delta[EV_US_CRC8_DROP], delta[EV_US_LLID_DROP], delta[EV_US_FCS_DROP], delta[EV_US_FEC_MARKED],
                  delta[EV_US_MPCP_DROP], delta[EV_BURST_UNEXPECTED], delta[EV_FEC_CW_FAIL]));
  check(delta_1g[0] == 0 && delta_1g[1] == pma.expect_cw_corr && delta_1g[2] == pma.expect_symbols &&
        delta_1g[3] == 0 && delta_1g[4] == 0,
        $sformatf("%s: %s, expected FEC1G_CW_CORR=%0d FEC1G_SYMBOLS=%0d", name, counters_1g_text(delta_1g),
                  pma.expect_cw_corr, pma.expect_symbols));
  $display("RESULT: code_marks %s %s us_code_drop=%0d collision=%0d reg_done=%0d", name,
           failures + sb.us_failures == failed_before ? "passed" : "FAILED", delta[EV_US_CODE_DROP],
           delta[EV_COLLISION], delta[EV_REG_DONE]);
endtask

// Client frame lengths with FCS, each of 64 bytes or more
function automatic void code_lengths(int count, output int lengths[$]);
  lengths.delete();
  for (int i = 0; i < count; i++) lengths.push_back(rng.range(64, 300));
endfunction

// A 10G ONU, a 1G ONU without FEC and one with FEC, each with one link under
// host grants. Every case is one burst, and a failing case leaves the next
// ones to run. Three more ONUs then register with a damaged REGISTER_REQ first.
task automatic test_code_marks();
  bit done_10g, done_plain, done_fec;
  int onu_10g = 0, onu_plain = 1, onu_fec = 2;
  int lengths[$];
  set_limit(1_500_000);
  cfg_disc_period = 30_000;
  start_up(3_000_000);
  bring_up(1, 1, 1000, 1000, 1000, 400_000, done_10g);
  bring_up_1g(1, 1, 1500, 1500, 1000, 400_000, done_plain);
  cfg_fec_1g = 1'b1;
  bring_up_1g(1, 1, 2000, 2000, 1000, 400_000, done_fec);
  apb.write(A_CTRL, 32'h0);
  if (!done_10g || !done_plain || !done_fec) return;
  check_llid_1g(onu_plain, 0, 1'b0);
  check_llid_1g(onu_fec, 0, 1'b1);
  sb.marked_checked = 1'b1;
  wait_cycles(20_000);

  // 1G without FEC
  code_lengths(3, lengths);
  code_case("plain_v_data", onu_plain, F1G_V_DATA, lengths, 1);
  code_lengths(3, lengths);
  code_case("plain_v_preamble", onu_plain, F1G_V_PREAMBLE, lengths, 1);
  code_lengths(3, lengths);
  code_case("plain_v_start", onu_plain, F1G_V_START, lengths, 1);
  code_lengths(3, lengths);
  code_case("plain_v_last", onu_plain, F1G_V_LAST, lengths, 1);
  code_lengths(2, lengths);
  code_case("plain_v_report", onu_plain, F1G_V_REPORT, lengths, -1);
  code_lengths(3, lengths);
  code_case("plain_special", onu_plain, F1G_SPECIAL, lengths, 1);
  code_lengths(3, lengths);
  code_case("plain_comma_odd", onu_plain, F1G_COMMA_ODD, lengths, 1);
  lengths = '{rng.range(64, 300), 2004, rng.range(64, 300)};
  code_case("plain_oversize", onu_plain, F1G_NONE, lengths, -1);

  // 1G with FEC
  code_lengths(3, lengths);
  code_case("fec_v_data", onu_fec, F1G_V_DATA, lengths, 1);
  code_lengths(3, lengths);
  code_case("fec_v_last", onu_fec, F1G_V_LAST, lengths, 1);
  code_lengths(2, lengths);
  code_case("fec_v_report", onu_fec, F1G_V_REPORT, lengths, -1);
  code_lengths(3, lengths);
  code_case("fec_parity_violation", onu_fec, F1G_PARITY_VIOLATION, lengths, 1);
  code_lengths(3, lengths);
  code_case("fec_parity_disparity", onu_fec, F1G_PARITY_DISPARITY, lengths, 1);
  code_lengths(3, lengths);
  code_case("fec_comma_odd", onu_fec, F1G_COMMA_ODD, lengths, 1);
  code_lengths(3, lengths);
  code_case("fec_comma_even", onu_fec, F1G_COMMA_EVEN, lengths, 1);
  lengths = '{rng.range(64, 300), 2004, rng.range(64, 300)};
  code_case("fec_oversize", onu_fec, F1G_NONE, lengths, -1);

  // 10G. A frame whose terminate block is replaced is the last of its burst,
  // and its /T/ falls in lane 0, so its bytes up to the FCS are all sent.
  code_lengths(3, lengths);
  code_case("10g_error_data", onu_10g, BLK_ERROR_DATA, lengths, 1);
  code_lengths(3, lengths);
  code_case("10g_reserved_data", onu_10g, BLK_RESERVED_DATA, lengths, 1);
  code_lengths(3, lengths);
  code_case("10g_type_data", onu_10g, BLK_TYPE_DATA, lengths, 1);
  lengths = '{rng.range(64, 300), 8 * rng.range(8, 37)};
  code_case("10g_error_last", onu_10g, BLK_ERROR_LAST, lengths, 1);
  lengths = '{rng.range(64, 300), 8 * rng.range(8, 37)};
  code_case("10g_type_last", onu_10g, BLK_TYPE_LAST, lengths, 1);
  code_lengths(2, lengths);
  code_case("10g_error_report", onu_10g, BLK_ERROR_REPORT, lengths, -1);
  lengths = '{rng.range(64, 300), 8 * rng.range(8, 37), rng.range(64, 300)};
  code_case("10g_term_codes", onu_10g, BLK_TERM_CODES, lengths, 1);
  lengths = '{rng.range(64, 300), 2004, rng.range(64, 300)};
  code_case("10g_oversize", onu_10g, BLK_NONE, lengths, -1);

  // REGISTER_REQs in discovery windows
  disc_case("disc_plain_v", 1'b1, 1'b0, 2500);
  disc_case("disc_fec_v", 1'b1, 1'b1, 3000);
  disc_case("disc_10g_error", 1'b0, 1'b0, 3500);
endtask

// RUNS OF CODING DROPS

// Frame length with FCS that takes exactly the given number of blocks
function automatic int carrier_length(int blocks);
  return 8 * blocks - 16 + rng.range(0, 7);
endfunction

// One burst of a 10G link with its REPORT and two good frames on each side of
// a carrier frame, whose blocks kind turns into a run of starts
task automatic drop_run_case(string name, int onu, int kind, int blocks);
  int lengths[$];
  lengths = '{rng.range(64, 300), rng.range(64, 300), carrier_length(blocks), rng.range(64, 300), rng.range(64, 300)};
  drop_run_frames(name, onu, kind, lengths, 2);
endtask

// One burst of a 10G link with its REPORT and the client frames of the given
// lengths (FCS included), the one at target being the carrier of the run.
// Every start is one coding drop on the port and on the link, and the good
// frames must be delivered as sent. With slot 0 or 1 the carrier's last block
// must take that slot of its cycle, and with starts set the carrier must send
// exactly that many. The port count is read as soon as every drop must have
// reached it, again 400 cycles after the burst, and at the end.
task automatic drop_run_frames(string name, int onu, int kind, int lengths[$], int target, int slot = -1,
                               int starts = -1);
  int llid = bm_dpi_onu_link_llid(onu, 0);
  int failed_before = failures + sb.us_failures;
  int skipped_before = sb.us_skipped;
  int applied_before = pma.blocks_applied[kind];
  int ids[$];
  int drops, delivered, id, burst_blocks, codewords, last_slot;
  string line;
  logic [31:0] tight, early, symbols_first, symbols_last;
  longint launched, waited, last_cycle, link_first[CODE_LINK_COUNTERS], link_last[CODE_LINK_COUNTERS];
  counters_t first_counts, last_counts, delta;

  pma.clear_expect_1g();
  pma.run_drops = 0;
  pma.run_starts = 0;
  pma.fault_target = target;
  pma.block_plan[llid].push_back(kind);
  read_counters(first_counts);
  apb.read(A_FEC_SYMBOLS, symbols_first);
  if (STATS_EN) read_code_link(llid, link_first);

  foreach (lengths[i]) begin
    ids.push_back(bm_dpi_frame_new(lengths[i] - 4, longint'(rng.next())));
    void'(bm_dpi_onu_enqueue(onu, 0, ids[i]));
  end
  launched = pma.llid_burst_cycle[llid];
  host_grant(llid, host_grant_tq(llid, queued_units(llid, ids)));
  for (waited = 0; pma.llid_burst_cycle[llid] == launched && waited < 40_000; waited += 100) wait_cycles(100);
  check(pma.llid_burst_cycle[llid] != launched, $sformatf("%s: no burst for the host grant", name));

  // Burst blocks pair up from the first after the delimiter, and parity
  // blocks come in fours, so data block d takes slot d mod 2
  id = pma.llid_burst_id[llid];
  burst_blocks = bm_dpi_burst_info(id, BI_BLOCKS);
  codewords = (burst_blocks + 26) / 27;
  last_slot = kind == BLK_START_END ? (burst_blocks - 1) % 2 : -1;
  check(slot < 0 || last_slot == slot,
        $sformatf("%s: the run ends in slot %0d of its cycle, expected %0d", name, last_slot, slot));

  // Port reads after the run
  if (pma.llid_bursts[llid].size() > 0) begin
    // A frame's coding is checked before it is committed, and a committed
    // frame's first beat leaves at most 76 cycles after the cycle whose
    // i_pma_rx_data holds the last bit of its last block. A read set up 77
    // cycles after the run's last block must therefore count every drop.
    last_cycle = (pma.llid_bursts[llid][$].start_bit + pma.run_last_bit) / CYCLE_LINE_BITS;
    check(cycle < last_cycle + 76, $sformatf("%s: the run ended before its read could be set up", name));
    while (cycle < last_cycle + 76) wait_cycles(1);
    apb.read(A_COUNT + 16'(4 * EV_US_CODE_DROP), tight);

    while (cycle < pma.llid_bursts[llid][$].end_cycle + 400) wait_cycles(1);
    apb.read(A_COUNT + 16'(4 * EV_US_CODE_DROP), early);
    while (cycle < pma.llid_bursts[llid][$].end_cycle + 1500) wait_cycles(100);
  end
  for (waited = 0; sb.us_outstanding() > 0 && waited < 10_000; waited += 100) wait_cycles(100);
  read_counters(last_counts);
  apb.read(A_FEC_SYMBOLS, symbols_last);
  if (STATS_EN) read_code_link(llid, link_last);
  counter_delta(last_counts, first_counts, delta);

  drops = pma.expect_count[EV_US_CODE_DROP];
  delivered = lengths.size() - 1;
  check(pma.blocks_applied[kind] == applied_before + 1, $sformatf("%s: fault not applied", name));
  check(drops == pma.run_drops && drops == pma.run_starts && drops >= 5,
        $sformatf("%s: %0d drops expected from a run of %0d starts, %0d sent", name, drops, pma.run_drops,
                  pma.run_starts));
  check(starts < 0 || pma.run_starts == starts,
        $sformatf("%s: %0d starts sent, expected %0d", name, pma.run_starts, starts));
  check(sb.us_outstanding() == 0 && sb.us_skipped == skipped_before,
        $sformatf("%s: %0d good frame(s) never delivered, %0d passed over", name, sb.us_outstanding(),
                  sb.us_skipped - skipped_before));
  void'(sb.us_settle());
  check(delta[EV_US_CODE_DROP] == drops,
        $sformatf("%s: US_CODE_DROP %0d, expected %0d", name, delta[EV_US_CODE_DROP], drops));
  check(tight - first_counts[EV_US_CODE_DROP] == drops,
        $sformatf("%s: US_CODE_DROP %0d 77 cycles after the run, expected %0d", name,
                  tight - first_counts[EV_US_CODE_DROP], drops));
  check(early - first_counts[EV_US_CODE_DROP] == drops,
        $sformatf("%s: US_CODE_DROP %0d 400 cycles after the burst, expected %0d", name,
                  early - first_counts[EV_US_CODE_DROP], drops));
  check(delta[EV_US_FRAME] == delivered,
        $sformatf("%s: US_FRAME %0d, expected %0d", name, delta[EV_US_FRAME], delivered));
  check(delta[EV_US_MPCP] == 1, $sformatf("%s: US_MPCP %0d, expected 1", name, delta[EV_US_MPCP]));
  check(delta[EV_US_CRC8_DROP] == 0 && delta[EV_US_LLID_DROP] == 0 && delta[EV_US_FCS_DROP] == 0 &&
        delta[EV_US_FEC_MARKED] == 0 && delta[EV_US_MPCP_DROP] == 0 && delta[EV_US_OVERFLOW_DROP] == 0,
        $sformatf("%s: CRC8 %0d, LLID %0d, FCS %0d, FEC_MARKED %0d, MPCP_DROP %0d, OVERFLOW %0d, expected none", name,
                  delta[EV_US_CRC8_DROP], delta[EV_US_LLID_DROP], delta[EV_US_FCS_DROP], delta[EV_US_FEC_MARKED],
                  delta[EV_US_MPCP_DROP], delta[EV_US_OVERFLOW_DROP]));
  check(delta[EV_BURST_OK] == 1 && delta[EV_BURST_CUT] == 0 && delta[EV_BURST_MISSED] == 0 &&
        delta[EV_BURST_UNEXPECTED] == 0 && delta[EV_FEC_CW_FAIL] == 0,
        $sformatf("%s: BURST_OK %0d, CUT %0d, MISSED %0d, UNEXPECTED %0d, FEC_CW_FAIL %0d", name, delta[EV_BURST_OK],
                  delta[EV_BURST_CUT], delta[EV_BURST_MISSED], delta[EV_BURST_UNEXPECTED], delta[EV_FEC_CW_FAIL]));
  check(delta[EV_FEC_CW_OK] == codewords && delta[EV_FEC_CW_CORR] == 0 && symbols_last == symbols_first,
        $sformatf("%s: FEC_CW_OK %0d, CORR %0d, FEC_SYMBOLS %0d, expected %0d clean codewords", name,
                  delta[EV_FEC_CW_OK], delta[EV_FEC_CW_CORR], symbols_last - symbols_first, codewords));
  if (STATS_EN)
    check(link_last[0] - link_first[0] == drops && link_last[1] - link_first[1] == delivered &&
          link_last[2] - link_first[2] == 1,
          $sformatf("%s: link %0d counts US_CODE_DROP %0d, US_FRAMES %0d, MPCP_REPORT %0d, expected %0d, %0d, 1", name,
                    llid, link_last[0] - link_first[0], link_last[1] - link_first[1], link_last[2] - link_first[2],
                    drops, delivered));
  line = $sformatf("RESULT: code_drop_burst %s %s blocks=%0d expected=%0d port=%0d port_tight=%0d", name,
                   failures + sb.us_failures == failed_before ? "passed" : "FAILED", (lengths[target] + 16) / 8, drops,
                   delta[EV_US_CODE_DROP], tight - first_counts[EV_US_CODE_DROP]);
  $display("%s port_early=%0d link=%0d us_frame=%0d fec_cw_ok=%0d slot=%0d", line, early - first_counts[EV_US_CODE_DROP],
           STATS_EN ? int'(link_last[0] - link_first[0]) : -1, delta[EV_US_FRAME], delta[EV_FEC_CW_OK], last_slot);
endtask

// A carrier that ends the burst after four good frames. Its run of starts
// replaces its terminate block too, so the burst end cuts the last /S/
// frame. The first good frame takes one block more when that puts the
// carrier's last block in the given slot.
task automatic drop_end_case(string name, int onu, int blocks, int slot);
  int lengths[$];
  int good = 0;
  repeat (4) lengths.push_back(rng.range(64, 292));
  foreach (lengths[i]) good += (lengths[i] + 16) / 8;
  if ((MPCP_BLOCKS + good + blocks - 1) % 2 != slot) lengths[0] += 8;
  lengths.push_back(carrier_length(blocks));
  drop_run_frames(name, onu, BLK_START_END, lengths, 4, slot);
endtask

// Two 10G ONUs with one link each under host grants. Back-to-back starts
// give up to two drops a cycle, and starts with a data or error block after
// each give one a cycle. Run lengths of both parities shift the drops
// between the two block lanes.
task automatic test_code_drop_burst();
  bit done;
  bit [255:0] registered;
  int lengths[$];
  int other;
  longint waited;
  set_limit(2_000_000);
  cfg_disc_period = 30_000;
  start_up(3_000_000);
  bring_up(2, 1, 1000, 3000, 1000, 400_000, done);
  apb.write(A_CTRL, 32'h0);
  if (!done) return;
  sb.marked_checked = 1'b1;
  wait_cycles(20_000);

  // Back-to-back starts
  drop_run_case("start_run_10", 0, BLK_START_RUN, 10);
  drop_run_case("start_run_11", 1, BLK_START_RUN, 11);
  drop_run_case("start_run_31", 0, BLK_START_RUN, 31);
  drop_run_case("start_run_32", 1, BLK_START_RUN, 32);
  drop_run_case("start_run_100", 0, BLK_START_RUN, 100);
  drop_run_case("start_run_249", 1, BLK_START_RUN, 249);

  // A data block after each start
  drop_run_case("start_data_40", 0, BLK_START_DATA, 40);
  drop_run_case("start_data_63", 1, BLK_START_DATA, 63);

  // An error block after each start
  drop_run_case("start_error_40", 1, BLK_START_ERROR, 40);
  drop_run_case("start_error_63", 0, BLK_START_ERROR, 63);

  // Runs that end the burst. In slot 1 the last cycle holds three drops.
  drop_end_case("end_run_20_slot0", 0, 20, 0);
  drop_end_case("end_run_20_slot1", 1, 20, 1);
  drop_end_case("end_run_21_slot0", 0, 21, 0);
  drop_end_case("end_run_21_slot1", 1, 21, 1);
  drop_end_case("end_run_248_slot1", 0, 248, 1);
  drop_end_case("end_run_249_slot1", 1, 249, 1);

  // One ONU left registered
  other = bm_dpi_onu_link_llid(1, 0);
  apb.write(A_DEREG, other);
  for (waited = 0; bm_dpi_onu_link_state(1, 0) != 0 && waited < 40_000; waited += 100) wait_cycles(100);
  wait_cycles(2000);
  registered_bitmap(registered);
  check(bm_dpi_onu_link_state(1, 0) == 0 && !registered[other], $sformatf("LLID %0d still registered", other));

  // Five frames with one host grant, the middle one 380 bytes before its FCS,
  // so that its 48 blocks between /S/ and terminate make 49 starts
  lengths = '{rng.range(64, 120), rng.range(64, 120), 384, rng.range(64, 120), rng.range(64, 120)};
  drop_run_frames("one_onu_380", 0, BLK_START_RUN, lengths, 2, -1, 49);
endtask

task automatic run_test_codes(string name, output bit found);
  found = 1'b1;
  case (name)
    "code_marks": test_code_marks();
    "code_drop_burst": test_code_drop_burst();
    default: found = 1'b0;
  endcase
endtask
