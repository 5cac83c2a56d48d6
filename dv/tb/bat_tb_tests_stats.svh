// STATISTICS TESTS

localparam int STATS_SNAPSHOT = 8;  // STATS_CMD bits
localparam int STATS_CLEAR_ALL = 9;
localparam int STATS_BUSY = 0;  // STATS_STATUS bit
localparam int STATS_CLEAR_CYCLES = 256;
localparam int SNAPSHOT_CYCLES = 14;  // write to SNAP complete
localparam int MIB_READ_AGE = 16;  // a read holds every event this many cycles before its setup
localparam int BENCH_SLACK = 3;  // bench cycle count against the design's, either way

typedef struct {
  int          link;
  int          word;
  longint      setup;
  longint      zero_lo;  // the link's last zeroing before the read
  longint      zero_hi;
  logic [31:0] value;
} mib_read_t;

typedef struct {
  int     link;
  longint from_lo;  // the zeroing before it
  longint from_hi;
  longint written;
  longint values[LINK_COUNTERS];  // octets whole in the LO index
} snapshot_t;

snapshot_t stats_snaps[$];
longint    stats_zero_lo[256];  // the last zeroing of each link's counters, as a range of cycles
longint    stats_zero_hi[256];
bit        stats_cleared[256];  // zeroed by CLEAR_ALL since the last reset
longint    stats_snap_sum[256][LINK_COUNTERS];  // snapshot totals since the last reset, octets whole in the LO index
int        stats_snapshots;
int        stats_mismatches;
mib_read_t stats_reads[$];
int        stats_read_wait_max;

string     mib_names[LINK_COUNTERS] = '{
    "DS_FRAMES", "DS_OCTETS_LO", "DS_OCTETS_HI", "DS_UNREG_DROP", "DS_OVERSIZE", "DS_CLIENT_ERR",
    "DS_UNDERRUN", "DS_RESET_DISCARD", "US_FRAMES", "US_OCTETS_LO", "US_OCTETS_HI", "US_CRC8_DROP",
    "US_LLID_DROP", "US_FCS_DROP", "US_CODE_DROP", "US_FEC_MARKED", "US_OVERFLOW_DROP", "MPCP_REPORT",
    "MPCP_REG_REQ", "MPCP_REG_ACK", "MPCP_DROP", "GRANTS", "BURST_OK", "BURST_MISSED", "BURST_CUT",
    "BURST_DEREG"};

// COMMON STEPS

function automatic void stats_forget();
  for (int link = 0; link < 256; link++) begin
    stats_zero_lo[link] = -1;
    stats_zero_hi[link] = -1;
    stats_cleared[link] = 1'b0;
    for (int k = 0; k < LINK_COUNTERS; k++) stats_snap_sum[link][k] = 0;
  end
  stats_reads.delete();
  stats_snaps.delete();
endfunction

// The per-link model runs from the first reset, and the frame that the reset
// discards goes to link 250, which no ONU gets. Grants are kept short so that
// every link sends many bursts.
task automatic stats_setup();
  mib.enabled = 1'b1;
  poll_max_tq = 600;
  reset_discard_link = 250;
  stats_forget();
endtask

function automatic void stats_mark_registered();
  for (int k = 0; k < pma.onus; k++)
    for (int l = 0; l < 2; l++)
      if (bm_dpi_onu_link_state(k, l) == 2) mib.registered[bm_dpi_onu_link_llid(k, l)] = 1'b1;
endfunction

function automatic void stats_mismatch(string text);
  stats_mismatches++;
  failures++;
  if (stats_mismatches <= 40) $error("%s", text);
endfunction

function automatic bit is_octets_hi(int word);
  return word == LINK_DS_OCTETS_HI || word == LINK_US_OCTETS_HI;
endfunction

// Range of MIB word `word` of a link between a zeroing and a read
function automatic void word_range(int link, int word, longint from_lo, longint from_hi, longint to_lo,
                                   longint to_hi, output longint low, output longint high);
  low = 0;
  high = 0;
  if (word >= LINK_COUNTERS) return;
  mib.range(link, is_octets_hi(word) ? word - 1 : word, from_lo, from_hi, to_lo, to_hi, low, high);
  if (is_octets_hi(word)) begin
    low = low >> 32;
    high = high >> 32;
  end else if (high > 64'hFFFF_FFFF) begin
    // A carry into the HI word may lie in the range, which leaves the LO word unchecked
    low = 0;
    high = 64'hFFFF_FFFF;
  end
endfunction

// A read right after an access cut by i_presetn may wait twice the bound
task automatic mib_read(int link, int word, output logic [31:0] value, input int wait_bound = HOST_WAIT_MAX);
  mib_read_t entry;
  entry.setup = cycle;
  apb.read(A_MIB + 16'(128 * link + 4 * word), value);
  if (wait_bound == HOST_WAIT_MAX && apb.last_wait > stats_read_wait_max) stats_read_wait_max = apb.last_wait;
  check(apb.last_wait <= wait_bound, $sformatf("MIB[%0d][%0d] read waited %0d cycles", link, word, apb.last_wait));
  entry.link = link;
  entry.word = word;
  entry.zero_lo = stats_zero_lo[link];
  entry.zero_hi = stats_zero_hi[link];
  entry.value = value;
  stats_reads.push_back(entry);
endtask

// Every read against the events between the link's last zeroing and the read.
// Run once the log is complete, because drops and missed windows are only
// known some time after the design counts them.
function automatic void check_reads(string label);
  longint low, high;
  int checked = 0, open_ranges = 0;
  foreach (stats_reads[i]) begin
    mib_read_t entry = stats_reads[i];
    word_range(entry.link, entry.word, entry.zero_lo, entry.zero_hi, entry.setup - MIB_READ_AGE - BENCH_SLACK,
               entry.setup + 2 * BENCH_SLACK, low, high);
    checked++;
    open_ranges += low != high;
    if (longint'(entry.value) < low || longint'(entry.value) > high)
      stats_mismatch($sformatf("%s: MIB[%0d] %s read %0d at cycle %0d, expected %0d to %0d", label, entry.link,
                               entry.word < LINK_COUNTERS ? mib_names[entry.word] : "reserved", entry.value, entry.setup,
                               low, high));
  end
  $display("RESULT: %s mib_reads_checked=%0d not_exact=%0d read_wait_max=%0d", label, checked, open_ranges,
           stats_read_wait_max);
endfunction

// SNAPSHOT AND CLEAR

task automatic stats_snapshot(int link);
  logic [31:0] status, value;
  logic [31:0] words[LINK_COUNTERS];
  longint written, polled;
  snapshot_t entry;
  bit error;
  int polls = 0;

  apb.write_status(A_STATS_CMD, 32'(link) | (32'h1 << STATS_SNAPSHOT), error);
  written = cycle;
  check(!error, $sformatf("SNAPSHOT of link %0d completed with PSLVERR", link));
  do begin
    polled = cycle;
    apb.read(A_STATS_STATUS, status);
    polls++;
    if (status[STATS_BUSY] && polled > written + SNAPSHOT_CYCLES + BENCH_SLACK)
      check(0, $sformatf("STATS_STATUS.BUSY still set %0d cycles after a SNAPSHOT", polled - written));
  end while (status[STATS_BUSY] && polls < 20);
  check(status[15:8] == link[7:0], $sformatf("STATS_STATUS names link %0d after a SNAPSHOT of link %0d", status[15:8],
                                             link));
  for (int k = 0; k < LINK_COUNTERS; k++) apb.read(A_SNAP + 16'(4 * k), words[k]);

  entry.link = link;
  entry.from_lo = stats_zero_lo[link];
  entry.from_hi = stats_zero_hi[link];
  entry.written = written;
  for (int k = 0; k < LINK_COUNTERS; k++) begin
    if (is_octets_hi(k)) begin
      check(words[k][31:16] == 0, $sformatf("SNAP %s holds 0x%08h", mib_names[k], words[k]));
      continue;
    end
    entry.values[k] = k == LINK_DS_OCTETS_LO || k == LINK_US_OCTETS_LO ? {words[k+1][15:0], words[k]} :
        longint'(words[k]);
    stats_snap_sum[link][k] += entry.values[k];
  end
  stats_snaps.push_back(entry);
  stats_zero_lo[link] = written - BENCH_SLACK;
  stats_zero_hi[link] = written + SNAPSHOT_CYCLES + BENCH_SLACK;
  stats_snapshots++;
endtask

// Each snapshot holds the events after the previous zeroing of its link up
// to its own. Checked once the log is complete, like the reads.
function automatic void check_snapshots(string label);
  longint low, high;
  foreach (stats_snaps[i]) begin
    snapshot_t entry = stats_snaps[i];
    for (int k = 0; k < LINK_COUNTERS; k++) begin
      if (is_octets_hi(k)) continue;
      mib.range(entry.link, k, entry.from_lo, entry.from_hi, entry.written - BENCH_SLACK,
                entry.written + SNAPSHOT_CYCLES + BENCH_SLACK, low, high);
      if (entry.values[k] < low || entry.values[k] > high)
        stats_mismatch($sformatf("%s: SNAP %s of link %0d at cycle %0d is %0d, expected %0d to %0d", label,
                                 mib_names[k], entry.link, entry.written, entry.values[k], low, high));
    end
  end
  $display("RESULT: %s snapshots_checked=%0d", label, stats_snaps.size());
endfunction

// CLEAR_ALL zeroes link n in cycle w + 2 + n, and events from w + n - 8 to
// w + n - 1 may land on either side
task automatic stats_clear_all(output longint written);
  bit error;
  apb.write_status(A_STATS_CMD, 32'h1 << STATS_CLEAR_ALL, error);
  written = cycle;
  check(!error, "CLEAR_ALL completed with PSLVERR");
  for (int link = 0; link < 256; link++) begin
    stats_zero_lo[link] = written + link - 8 - BENCH_SLACK;
    stats_zero_hi[link] = written + link - 1 + BENCH_SLACK;
    stats_cleared[link] = 1'b1;
  end
endtask

// FINAL CHECK

// Reads every word of every link once traffic has stopped. Each must lie
// between the events certainly and possibly counted since the link's last
// zeroing, and a link zeroed by snapshots alone must give its totals exactly:
// its snapshots plus this reading.
task automatic stats_check_all(string label);
  logic [31:0] words[LINK_WORDS];
  longint setup[LINK_WORDS];
  longint low, high, counted, total;
  int used = 0, exact = 0, zero_links = 0, open_ranges = 0;
  string line;

  for (int link = 0; link < 256; link++) begin
    for (int word = 0; word < LINK_WORDS; word++) begin
      setup[word] = cycle;
      mib_read(link, word, words[word]);
    end
    if (!mib.used(link)) begin
      for (int word = 0; word < LINK_WORDS; word++)
        if (words[word] != 0)
          stats_mismatch($sformatf("%s: unused link %0d reads %0d in word %0d", label, link, words[word], word));
      zero_links++;
      continue;
    end
    used++;
    line = $sformatf("RESULT: %s link %0d:", label, link);
    for (int word = LINK_COUNTERS; word < LINK_WORDS; word++)
      if (words[word] != 0) stats_mismatch($sformatf("%s: MIB[%0d] word %0d reads %0d", label, link, word, words[word]));
    for (int k = 0; k < LINK_COUNTERS; k++) begin
      if (is_octets_hi(k)) continue;
      counted = k == LINK_DS_OCTETS_LO || k == LINK_US_OCTETS_LO ? {words[k+1][15:0], words[k]} : longint'(words[k]);
      if (k == LINK_DS_OCTETS_LO || k == LINK_US_OCTETS_LO)
        check(words[k+1][31:16] == 0, $sformatf("MIB[%0d] %s holds 0x%08h", link, mib_names[k+1], words[k+1]));
      mib.range(link, k, stats_zero_lo[link], stats_zero_hi[link], setup[k] - MIB_READ_AGE - BENCH_SLACK,
                setup[k] + 2 * BENCH_SLACK, low, high);
      open_ranges += low != high;
      if (counted < low || counted > high)
        stats_mismatch($sformatf("%s: MIB[%0d] %s reads %0d, expected %0d to %0d", label, link, mib_names[k], counted,
                                 low, high));
      total = mib.total(link, k);
      if (!stats_cleared[link]) begin
        exact++;
        if (stats_snap_sum[link][k] + counted != total)
          stats_mismatch($sformatf("%s: link %0d %s: snapshots %0d plus reading %0d, %0d events", label, link,
                                   mib_names[k], stats_snap_sum[link][k], counted, total));
      end
      if (total != 0) line = {line, $sformatf(" %s=%0d", mib_names[k], total)};
    end
    $display("%s", line);
  end
  $display("RESULT: %s links_used=%0d links_zero=%0d exact_counters=%0d not_exact=%0d snapshots=%0d mismatches=%0d",
           label, used, zero_links, exact, open_ranges, stats_snapshots, stats_mismatches);
endtask

// TRAFFIC

// A client frame with EtherType 0x8808 and an opcode that no MPCP unit takes
function automatic int fake_mpcp_frame();
  int id = bm_dpi_frame_new(60, longint'(rng.next()));
  int opcodes[3] = '{16'h0002, 16'h0007, 16'h00FF};
  int opcode = opcodes[rng.range(0, 2)];
  bm_dpi_frame_poke(id, 12, 8'h88);
  bm_dpi_frame_poke(id, 13, 8'h08);
  bm_dpi_frame_poke(id, 14, opcode >> 8);
  bm_dpi_frame_poke(id, 15, opcode & 8'hFF);
  mib.fake_mpcp[id] = 1'b1;
  return id;
endfunction

// Upstream frames on one link. Runts and giants fail the coding check, and
// the rest are legal frames of min_len to max_len bytes.
function automatic void stats_queue_link(int onu, int link, int count, int min_len, int max_len, int runt_permille,
                                         int giant_permille, int fake_permille);
  for (int i = 0; i < count; i++) begin
    int draw = rng.range(0, 999);
    int id;
    if (draw < runt_permille) id = bm_dpi_frame_new(rng.range(20, 59), longint'(rng.next()));
    else if (draw < runt_permille + giant_permille) id = bm_dpi_frame_new(rng.range(1997, 2040), longint'(rng.next()));
    else if (draw < runt_permille + giant_permille + fake_permille) id = fake_mpcp_frame();
    else id = random_frame(min_len, max_len);
    void'(bm_dpi_onu_enqueue(onu, link, id));
  end
endfunction

function automatic void stats_queue_upstream(int per_link, int runt_permille, int giant_permille, int fake_permille);
  for (int k = 0; k < pma.onus; k++)
    for (int l = 0; l < 2; l++)
      if (bm_dpi_onu_link_state(k, l) == 2)
        stats_queue_link(k, l, per_link, 60, 1996, runt_permille, giant_permille, fake_permille);
endfunction

// Downstream frames to the given links, with broadcast frames, frames for
// links that are not registered, and client errors, underruns and oversize
// frames when errors is set
function automatic void stats_downstream(int frames, int links[$], int unregistered[$], bit errors);
  for (int i = 0; i < frames; i++) begin
    int draw = rng.range(0, 999);
    int link = links[rng.range(0, links.size() - 1)];
    if (draw < 60) begin
      src.send(random_frame(14, 1996), rng.range(0, 255), 1'b1);
    end else if (draw < 100 && unregistered.size() > 0) begin
      src.send(random_frame(14, 1996), unregistered[rng.range(0, unregistered.size() - 1)], 1'b0, 1'b0, -1, 1'b0);
    end else if (errors && draw < 115) begin
      src.send(random_frame(14, 900), link, 1'b0, 1'b1);
    end else if (errors && draw < 125) begin
      int id = random_frame(200, 1500);
      src.send(id, link, 1'b0, 1'b0, rng.range(1, (bm_dpi_frame_len(id) + 15) / 16 - 1));
    end else if (errors && draw < 130) begin
      src.send(bm_dpi_frame_new(rng.range(1997, 2100), longint'(rng.next())), link, 1'b0);
    end else begin
      src.send(random_frame(14, 1996), link, 1'b0);
    end
  end
endfunction

// Stretches of upstream backpressure, each started while frames are on
// their way and long enough to fill the output buffer
task automatic stats_backpressure(int stretches);
  for (int i = 0; i < stretches; i++) begin
    int waited = 0;
    while (sb.us_outstanding() < 8 && waited < 50_000) begin
      wait_cycles(100);
      waited += 100;
    end
    sink.hold_low = 1'b1;
    wait_cycles(rng.range(3000, 6000));
    sink.hold_low = 1'b0;
    wait_cycles(rng.range(1000, 4000));
  end
endtask

// Polled, because Verilator does not wake a wait on a function call
task automatic wait_source_idle();
  while (!src.idle()) @(posedge clk);
endtask

// Waits until every window is closed or answered and every burst has landed
task automatic stats_wait_windows(int limit_cycles);
  int waited = 0;
  while ((pma.open_windows > 0 || pma.pending.size() > 0) && waited < limit_cycles) begin
    wait_cycles(500);
    waited += 500;
  end
  check(pma.open_windows == 0 && pma.pending.size() == 0,
        $sformatf("%0d windows still open and %0d bursts on the fiber after %0d cycles", pma.open_windows,
                  pma.pending.size(), limit_cycles));
endtask

// Waits until an LLID has had no open window for 3,000 cycles, so that no
// grant written before is still on its way to the line
task automatic stats_wait_link_quiet(int llid, int limit_cycles);
  int waited = 0, quiet = 0;
  while (quiet < 3000 && waited < limit_cycles) begin
    quiet = pma.llid_windows(llid) > 0 ? 0 : quiet + 100;
    wait_cycles(100);
    waited += 100;
  end
  check(quiet >= 3000, $sformatf("LLID %0d still has open windows", llid));
endtask

// Stops the traffic and lets every frame, window and burst settle
task automatic stats_quiesce(bit backpressure_used);
  bit done;
  int waited = 0;
  while (onu_queued() > 0 && waited < 1_200_000) begin
    wait_cycles(1000);
    waited += 1000;
  end
  check(onu_queued() == 0, $sformatf("%0d upstream frames still queued at the ONUs", onu_queued()));
  sink.hold_low = 1'b0;
  sink.ready_permille = 1000;
  poll_on = 1'b0;
  wait (!poll_busy);
  drain(400_000);
  stats_wait_windows(200_000);
  wait_cycles(5000);
  if (backpressure_used) void'(sb.us_settle());
  check(sb.us_outstanding() == 0, $sformatf("%0d upstream frames never delivered", sb.us_outstanding()));
  check(sb.ds_outstanding() == 0, $sformatf("%0d downstream frames never on the line", sb.ds_outstanding()));
endtask

function automatic void stats_bench_checks(string label);
  string line = $sformatf("RESULT: %s faults", label);
  string kinds[FAULT_KINDS] = '{"none", "fec_fail", "crc8", "fcs", "cut", "correctable"};
  check(pma.unmatched_bursts == 0, $sformatf("%0d unicast bursts answered no window", pma.unmatched_bursts));
  check(pma.ambiguous_bursts == 0, $sformatf("%0d bursts reached the OLT next to their LLID's DEREG",
                                             pma.ambiguous_bursts));
  for (int kind = 1; kind < FAULT_KINDS; kind++) line = {line, $sformatf(" %s=%0d", kinds[kind], pma.faults_applied[kind])};
  $display("%s gates_dropped=%0d", line, pma.gates_dropped);
endfunction

// Each counter must have been driven above zero on some link, or the test
// proves nothing about it
function automatic void stats_check_exercised(string label, bit skip[LINK_COUNTERS]);
  for (int k = 0; k < LINK_COUNTERS; k++) begin
    longint sum = 0;
    if (is_octets_hi(k) || skip[k]) continue;
    for (int link = 0; link < 256; link++) sum += mib.total(link, k);
    check(sum > 0, $sformatf("%s: no event of %s was made", label, mib_names[k]));
  end
endfunction

// Port counters that only per-link events move in these tests
function automatic void stats_check_ports(counters_t counts);
  int pairs[7][2] = '{
      '{EV_DS_UNREG_DROP, LINK_DS_UNREG_DROP}, '{EV_DS_OVERSIZE, LINK_DS_OVERSIZE},
      '{EV_DS_CLIENT_ERR, LINK_DS_CLIENT_ERR}, '{EV_DS_UNDERRUN, LINK_DS_UNDERRUN}, '{EV_US_FRAME, LINK_US_FRAMES},
      '{EV_US_OVERFLOW_DROP, LINK_US_OVERFLOW_DROP}, '{EV_BURST_DEREG, LINK_BURST_DEREG}};
  foreach (pairs[i]) begin
    longint sum = 0;
    for (int link = 0; link < 256; link++) sum += mib.total(link, pairs[i][1]);
    check(counts[pairs[i][0]] == sum, $sformatf("port counter %0d is %0d, the links' %s add up to %0d", pairs[i][0],
                                                 counts[pairs[i][0]], mib_names[pairs[i][1]], sum));
  end
endfunction

function automatic int unregistered_links(int first, int count, output int links[$]);
  links.delete();
  for (int link = first; link < 256 && links.size() < count; link++)
    if (!mib.registered[link] && link != reset_discard_link) links.push_back(link);
  return links.size();
endfunction

// Each fault kind planned on every link in turn, and some at random
function automatic void stats_plan_faults(int llids[$], int per_link, int random_permille);
  int kinds[$] = '{FAULT_FEC_FAIL, FAULT_CRC8, FAULT_FCS, FAULT_CUT, FAULT_CORRECTABLE};
  foreach (llids[i])
    for (int j = 0; j < per_link; j++) pma.fault_plan[llids[i]].push_back(kinds[(i + j) % kinds.size()]);
  pma.fault_kinds = kinds;
  pma.fault_permille = random_permille;
endfunction

// Fewest cycles between two events of one counter of a link, taken from the
// middle of their windows
function automatic longint min_spacing(int link, int counter);
  longint last = -1, fewest = NEVER;
  for (int i = 0; i < mib.events[link].size(); i++) begin
    mib_event_t entry = mib.events[link][i];
    longint at = (entry.earliest + entry.latest) / 2;
    if (entry.counter != counter || entry.latest == NEVER) continue;
    if (last >= 0 && at - last < fewest) fewest = at - last;
    last = at;
  end
  return fewest;
endfunction

// PER-LINK COUNTERS AFTER MIXED TRAFFIC WITH DROPS

task automatic test_stats_mib();
  bit done;
  int llids[$], unregistered[$];
  int dereg_llid, request_llid;
  counters_t counts;
  set_limit(4_000_000);
  stats_setup();
  cfg_disc_period = 30_000;
  start_up(400_000);
  poll_on = 1'b1;
  src.gap_max = 6;
  src.gap_permille = 200;
  bring_up(4, 2, 1000, 16_000, 700, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  stats_mark_registered();
  void'(registered_llids(llids));
  void'(unregistered_links(200, 2, unregistered));

  // Faults in bursts, two GATEs lost on the fiber and three client frames
  // sent with another link's LLID
  stats_plan_faults(llids, 3, 60);
  pma.drop_gates[llids[1]] = 1;
  pma.drop_gates[llids[4]] = 1;
  bm_dpi_onu_wrong_llid(0, 1, 2);
  bm_dpi_onu_wrong_llid(2, 0, 1);

  // Traffic both ways with drops, the upstream client stalled now and then
  fork
    stats_backpressure(4);
    begin
      stats_queue_upstream(30, 40, 20, 30);
      stats_downstream(500, llids, unregistered, 1'b1);
    end
  join
  stats_quiesce(1'b1);
  poll_on = 1'b1;

  // A burst on the fiber when the host deregisters its LLID, and an ONU's own
  // deregister request, on the two links of the last ONU
  dereg_llid = bm_dpi_onu_link_llid(3, 1);
  request_llid = bm_dpi_onu_link_llid(3, 0);
  poll_llid[dereg_llid] = 1'b0;
  poll_llid[request_llid] = 1'b0;
  pma.fault_plan[dereg_llid].delete();
  pma.fault_plan[request_llid].delete();
  pma.fault_permille = 0;
  stats_wait_link_quiet(dereg_llid, 100_000);
  stats_wait_link_quiet(request_llid, 100_000);
  stats_queue_link(3, 1, 3, 60, 400, 0, 0, 0);
  pma.llid_burst_cycle[dereg_llid] = 0;
  host_grant(dereg_llid, 3000);
  wait (pma.llid_burst_cycle[dereg_llid] != 0);
  apb.write(A_DEREG, dereg_llid);
  mib.dereg_cycle[dereg_llid] = cycle;
  mib.registered[dereg_llid] = 1'b0;
  bm_dpi_onu_dereg(3, 0);
  host_grant(request_llid, 500);
  wait_cycles(30_000);
  mib.registered[request_llid] = 1'b0;
  check(bm_dpi_onu_link_state(3, 0) == 0 && bm_dpi_onu_link_state(3, 1) == 0, "ONU 3 still holds a link");

  stats_quiesce(1'b0);
  read_counters(counts);
  print_counters("counters", counts);
  stats_check_all("stats_mib");
  check_reads("stats_mib");
  stats_check_ports(counts);
  stats_check_exercised("stats_mib", '{default: 1'b0});
  stats_bench_checks("stats_mib");
  check(counts[EV_DEREG] == 2, $sformatf("DEREG %0d, expected 2", counts[EV_DEREG]));
  check(counts[EV_DS_GATE_CANCEL] == 0, $sformatf("%0d GATEs cancelled, so some windows were never seen",
                                                  counts[EV_DS_GATE_CANCEL]));
  check(counts[EV_BURST_UNEXPECTED] == 0, $sformatf("%0d unexpected bursts", counts[EV_BURST_UNEXPECTED]));
  $display("RESULT: stats_mib us_delivered=%0d us_marked=%0d us_dropped_backpressure=%0d ds_frames=%0d", sb.us_matched,
           sb.us_marked, sb.us_skipped, sb.ds_matched + sb.ds_errored);
endtask

// SNAPSHOTS AND CLEAR UNDER FULL TRAFFIC

// Snapshots of random links while traffic runs, two on one link back to back
// now and then
task automatic stats_snapshot_loop(int count, int llids[$]);
  for (int i = 0; i < count; i++) begin
    int link = llids[rng.range(0, llids.size() - 1)];
    stats_snapshot(link);
    if (rng.chance(250)) stats_snapshot(link);
    wait_cycles(rng.range(300, 3000));
  end
endtask

task automatic test_stats_snapshot();
  bit done, error;
  int llids[$], unregistered[$];
  longint written, polled;
  logic [31:0] status, status_before;
  int busy_reads, rejected;
  bit skip[LINK_COUNTERS];
  set_limit(4_000_000);
  stats_setup();
  cfg_disc_period = 30_000;
  start_up(400_000);
  poll_on = 1'b1;
  bring_up(3, 2, 2000, 15_000, 700, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  stats_mark_registered();
  void'(registered_llids(llids));
  void'(unregistered_links(200, 1, unregistered));
  stats_plan_faults(llids, 2, 60);
  src.gap_max = 0;

  // Full traffic both ways with snapshots all along, and exact totals after it
  fork
    begin
      stats_queue_upstream(40, 30, 10, 20);
      stats_downstream(1200, llids, unregistered, 1'b1);
    end
    stats_backpressure(4);
    begin
      wait_cycles(2000);
      stats_snapshot_loop(40, llids);
    end
  join
  stats_quiesce(1'b1);
  stats_check_all("stats_snapshot_exact");

  // Traffic again, with a CLEAR_ALL and a port counter clear in the middle of it
  poll_on = 1'b1;
  fork
    begin
      stats_plan_faults(llids, 1, 60);
      stats_queue_upstream(30, 30, 10, 20);
      stats_downstream(1000, llids, unregistered, 1'b1);
    end
    stats_backpressure(2);
    begin
      wait_cycles(8000);
      stats_snapshot(llids[0]);
      apb.read(A_STATS_STATUS, status_before);
      stats_clear_all(written);

      // Commands while BUSY is set complete with PSLVERR and are dropped
      apb.write_status(A_STATS_CMD, 32'(llids[1]) | (32'h1 << STATS_SNAPSHOT), error);
      check(error, "SNAPSHOT right after CLEAR_ALL completed without PSLVERR");
      rejected += error;
      do begin
        polled = cycle;
        apb.read(A_STATS_STATUS, status);
        if (polled > written + BENCH_SLACK && polled < written + STATS_CLEAR_CYCLES - BENCH_SLACK) begin
          busy_reads++;
          check(status[STATS_BUSY], $sformatf("STATS_STATUS.BUSY clear %0d cycles into CLEAR_ALL", polled - written));
          check(status[15:8] == status_before[15:8], "STATS_STATUS link changed by a command written while BUSY");
          if (busy_reads % 20 == 10) begin
            apb.write_status(A_STATS_CMD, 32'(llids[2]) | (32'h1 << STATS_CLEAR_ALL), error);
            check(error, $sformatf("CLEAR_ALL %0d cycles into CLEAR_ALL completed without PSLVERR", cycle - written));
            rejected += error;
          end
        end
      end while (status[STATS_BUSY] && cycle < written + 400);
      check(!status[STATS_BUSY] && polled >= written + STATS_CLEAR_CYCLES - BENCH_SLACK &&
                polled <= written + STATS_CLEAR_CYCLES + 2 + BENCH_SLACK,
            $sformatf("STATS_STATUS.BUSY seen clear %0d cycles after CLEAR_ALL, expected %0d", polled - written,
                      STATS_CLEAR_CYCLES + 1));
      $display("RESULT: stats_snapshot clear_busy_reads=%0d commands_rejected=%0d busy_for=%0d", busy_reads, rejected,
               polled - written);
      apb.write(A_CTRL, 32'h100);
      stats_snapshot_loop(20, llids);
    end
  join
  stats_quiesce(1'b1);
  stats_check_all("stats_snapshot_after_clear");
  check_reads("stats_snapshot");
  check_snapshots("stats_snapshot");
  skip = '{default: 1'b0};
  skip[LINK_DS_RESET_DISCARD] = 1'b1;
  skip[LINK_US_LLID_DROP] = 1'b1;
  skip[LINK_MPCP_REG_REQ] = 1'b1;
  skip[LINK_BURST_MISSED] = 1'b1;
  skip[LINK_BURST_DEREG] = 1'b1;
  stats_check_exercised("stats_snapshot", skip);
  stats_bench_checks("stats_snapshot");
endtask

// EVENTS OF ONE LINK BACK TO BACK

task automatic test_stats_back_to_back();
  bit done;
  int link, other, unregistered[$];
  int group_tq;
  set_limit(3_000_000);
  stats_setup();
  cfg_disc_period = 30_000;
  start_up(400_000);
  poll_on = 1'b1;
  bring_up(2, 1, 2000, 3000, 1000, 800_000, done);
  apb.write(A_CTRL, 32'h0);
  stats_mark_registered();
  link = bm_dpi_onu_link_llid(0, 0);
  other = bm_dpi_onu_link_llid(1, 0);
  void'(unregistered_links(90, 1, unregistered));
  poll_llid[link] = 1'b0;
  stats_wait_link_quiet(link, 100_000);

  // Short downstream frames, one-beat frames with TUSER error and one-beat
  // frames for a link that is not registered, all back to back
  src.gap_max = 0;
  for (int i = 0; i < 600; i++) begin
    int draw = rng.range(0, 9);
    if (draw < 6) src.send(random_frame(14, 64), link, 1'b0);
    else if (draw < 8) src.send(random_frame(14, 16), link, 1'b0, 1'b1);
    else if (draw < 9) src.send(random_frame(14, 16), unregistered[0], 1'b0, 1'b0, -1, 1'b0);
    else src.send(random_frame(14, 64), other, 1'b0);
  end

  // Short upstream frames and runts in bursts granted four to a GATE, each
  // burst with a fault planned
  stats_queue_link(0, 0, 400, 60, 90, 150, 0, 50);
  for (int i = 0; i < 12; i++) pma.fault_plan[link].push_back(i % 3 == 0 ? FAULT_FEC_FAIL : i % 3 == 1 ? FAULT_CRC8 : FAULT_FCS);
  group_tq = bm_dpi_report_grant_tq(12 * 100, cfg_laser_on, cfg_sync_time);
  while (bm_dpi_onu_link_queue(0, 0) > 0) begin
    for (int g = 0; g < 4; g++) host_grant(link, group_tq, g == 3);
    wait_cycles(4000);
    stats_wait_link_quiet(link, 100_000);
  end
  stats_quiesce(1'b0);
  stats_check_all("stats_back_to_back");
  check_reads("stats_back_to_back");
  check(mib.total(link, LINK_BURST_OK) >= 4 * 8, $sformatf("only %0d bursts of link %0d", mib.total(link, LINK_BURST_OK),
                                                         link));
  stats_bench_checks("stats_back_to_back");
  $display("RESULT: stats_back_to_back link=%0d ds_frames=%0d us_frames=%0d grant_tq=%0d", link,
           mib.total(link, LINK_DS_FRAMES), mib.total(link, LINK_US_FRAMES), group_tq);
  $display("RESULT: stats_back_to_back min_spacing_cycles ds_frames=%0d ds_unreg_drop=%0d us_frames=%0d bursts=%0d",
           min_spacing(link, LINK_DS_FRAMES), min_spacing(unregistered[0], LINK_DS_UNREG_DROP),
           min_spacing(link, LINK_US_FRAMES), min_spacing(link, LINK_BURST_OK));
  check(min_spacing(unregistered[0], LINK_DS_UNREG_DROP) <= 2, "no two drops for one link within two cycles");
endtask

// ONE-BEAT ERRORED FRAMES AT THE SENT LANE'S WORST CASE

// Runs of consecutive cycles with a frame event of the downstream MAC, to
// show that the stream reached the rate that the statistics unit is sized on
int  sent_runs[4];  // runs of 1, 2, 3 and more cycles
int  sent_run;
bit  sent_watch;

// A read-only probe of bat_ds_mac's event port, absent from a netlist run
`ifndef BAT_NETLIST
always @(posedge clk) begin
  if (sent_watch && dut.u_ds_mac.o_link_evt[DS_LANE_SENT].valid) sent_run++;
  else if (sent_run != 0) begin
    sent_runs[sent_run > 3 ? 3 : sent_run - 1]++;
    sent_run = 0;
  end
end
`endif

task automatic test_stats_err_rate();
  bit done;
  int link, reads;
  logic [31:0] value;
  set_limit(3_000_000);
  stats_setup();
  cfg_disc_period = 30_000;
  start_up(400_000);
  poll_on = 1'b1;
  bring_up(1, 1, 2000, 3000, 1000, 800_000, done);
  apb.write(A_CTRL, 32'h0);
  stats_mark_registered();
  link = bm_dpi_onu_link_llid(0, 0);
  poll_llid[link] = 1'b0;
  stats_wait_link_quiet(link, 100_000);

  // One-beat frames with TUSER error back to back, and now and then a
  // 64-byte frame, whose /T/ lets the next errored frame end 2 blocks on
  sent_watch = 1'b1;
  src.gap_max = 0;
  for (int i = 0; i < 1500; i++) begin
    if (rng.range(0, 7) == 0) src.send(random_frame(64, 64), link, 1'b0);
    else src.send(random_frame(14, 16), link, 1'b0, 1'b1);
  end

  // MIB reads and snapshots of the link while the stream runs
  reads = 0;
  while (!src.idle() && reads < 400) begin
    if (reads % 8 == 7) stats_snapshot(link);
    else mib_read(link, rng.range(0, 2), value);
    reads++;
  end
  check(reads >= 8, $sformatf("only %0d MIB reads and snapshots while the stream ran", reads));
  stats_quiesce(1'b0);
  sent_watch = 1'b0;
  stats_check_all("stats_err_rate");
  check_reads("stats_err_rate");
  check(mib.total(link, LINK_DS_FRAMES) == 1500, $sformatf("%0d frames of link %0d counted by the model, 1500 sent",
                                                         mib.total(link, LINK_DS_FRAMES), link));
  check(sent_runs[1] > 0 && sent_runs[2] > 0, "the stream never sent frame events in 2 and 3 cycles running");
  stats_bench_checks("stats_err_rate");
  $display("RESULT: stats_err_rate link=%0d ds_frames=%0d runs_1_2_3_more=%0d,%0d,%0d,%0d reads=%0d", link,
           mib.total(link, LINK_DS_FRAMES), sent_runs[0], sent_runs[1], sent_runs[2], sent_runs[3], reads);
endtask

// DATAPATH AND APB RESETS

task automatic test_stats_rst();
  bit done, error;
  logic [31:0] value;
  int llids[$], unregistered[$], link, timeout, long_frame, waited;
  longint released;
  counters_t counts;
  set_limit(3_000_000);
  stats_setup();
  cfg_disc_period = 30_000;
  timeout = 60_000;
  start_up(timeout);
  poll_on = 1'b1;
  bring_up(3, 1, 2000, 12_000, 700, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  stats_mark_registered();
  void'(registered_llids(llids));
  void'(unregistered_links(200, 1, unregistered));
  stats_plan_faults(llids, 2, 60);
  src.gap_max = 4;
  src.gap_permille = 100;
  stats_queue_upstream(20, 30, 10, 20);
  stats_downstream(200, llids, unregistered, 1'b1);
  wait_cycles(20_000);
  stats_snapshot(llids[0]);

  // i_rst_n inside a unicast frame, with bursts on the fiber
  poll_on = 1'b0;
  wait (!poll_busy);
  wait_source_idle();
  wait_cycles(3000);
  link = llids[1];
  long_frame = random_frame(1500, 1996);
  src.send(long_frame, link, 1'b0);
  wait (src.in_frame);
  sb.ds_cut_allowed = 1'b1;
  sync_losses_allowed++;
  rst_n <= 1'b0;
  void'(sb.us_settle());
  sb.us_skipped = 0;
  mib.clear();
  pma.links_reset();
  stats_forget();
  for (int i = 0; i < 256; i++) begin
    mib.registered[i] = 1'b0;
    poll_llid[i] = 1'b0;
  end
  wait_cycles(6);
  rst_n <= 1'b1;
  released = cycle;

  // In the first cycle after the reset a MIB read ends with PSLVERR, because
  // the sweep runs, and the statistics registers read their reset values
  apb.read_status(A_MIB + 16'(128 * link), value, error);
  check(error && value == 0, $sformatf("MIB read in the first cycle after i_rst_n: 0x%08h, PSLVERR %0b", value, error));
  apb.read_status(A_STATS_STATUS, value, error);
  check(!error && value == 0, $sformatf("STATS_STATUS after i_rst_n: 0x%08h, PSLVERR %0b", value, error));
  for (int k = 0; k < LINK_COUNTERS; k++) begin
    apb.read_status(A_SNAP + 16'(4 * k), value, error);
    check(!error && value == 0, $sformatf("SNAP[%0d] after i_rst_n: 0x%08h, PSLVERR %0b", k, value, error));
  end
  wait_sweep();
  sb.ds_flush();

  // The client finishes its cut frame after the sweep, which discards it for its link
  void'(mib.add(link, LINK_DS_RESET_DISCARD, 1, released + 250, released + 300));
  wait_source_idle();
  wait_cycles(200);
  sb.ds_cut_allowed = 1'b0;
  apb.read(A_STATUS, value);
  check(value[STATUS_DISC_HOLD], "discovery not held after i_rst_n");

  // Nothing counted before the reset survives it
  stats_check_all("stats_rst_after_sweep");

  // The ONUs keep their LLIDs until their own timeout, and the host grants
  // none of them before that, because a GATE to an LLID that the reset freed
  // is cancelled and its window never seen on the line
  cfg_onu_timeout = timeout;
  configure_timing();
  waited = 0;
  while (waited < 200_000) begin
    int held = 0;
    for (int k = 0; k < pma.onus; k++) held += bm_dpi_onu_link_state(k, 0) != 0;
    if (held == 0) break;
    wait_cycles(1000);
    waited += 1000;
  end
  for (int k = 0; k < pma.onus; k++)
    check(bm_dpi_onu_count(k, ONU_TIMEOUT) == 1, $sformatf("ONU %0d did not time out once after i_rst_n", k));

  // They register again and carry traffic
  apb.write(A_CTRL, 32'h1);
  poll_on = 1'b1;
  wait_registered(1, 900_000, done);
  check(done, "ONUs did not register again after i_rst_n");
  wait_both_registered(1, 100_000, done);
  apb.write(A_CTRL, 32'h0);
  // Bursts for GATEs sent before the reset land in no window of the reset OLT
  $display("RESULT: stats_rst bursts_for_old_gates=%0d", pma.unmatched_bursts);
  pma.unmatched_bursts = 0;
  stats_mark_registered();
  void'(registered_llids(llids));
  stats_queue_upstream(20, 30, 10, 20);
  stats_downstream(200, llids, unregistered, 1'b1);
  wait_cycles(10_000);

  // i_presetn alone in mid-traffic, cutting a MIB read short, then a MIB read
  // in the first cycle after it and a snapshot
  apb.start_read(A_MIB + 16'(128 * llids[0] + 4 * LINK_DS_FRAMES));
  presetn <= 1'b0;
  @(posedge clk);
  apb.abandon();
  wait_cycles(4);
  presetn <= 1'b1;
  mib_read(llids[0], LINK_US_FRAMES, value, 2 * HOST_WAIT_MAX);
  stats_snapshot(llids[1]);
  stats_quiesce(1'b0);
  read_counters(counts);
  print_counters("counters", counts);
  stats_check_all("stats_rst_end");
  check_reads("stats_rst");
  check_snapshots("stats_rst");
  stats_bench_checks("stats_rst");
  check(counts[EV_REG_DONE] == 3, $sformatf("REG_DONE %0d after i_rst_n, expected 3", counts[EV_REG_DONE]));
  check(counts[EV_DS_GATE_CANCEL] == 0, $sformatf("%0d GATEs cancelled, so some windows were never seen",
                                                  counts[EV_DS_GATE_CANCEL]));
  $display("RESULT: stats_rst discard_link=%0d reregistered=%0d", link, llids.size());
endtask

// MIB READ WAIT UNDER FULL TRAFFIC

task automatic test_stats_window_bound();
  bit done;
  int llids[$], unregistered[$], reads;
  logic [31:0] value;
  set_limit(3_000_000);
  stats_setup();
  cfg_disc_period = 30_000;
  start_up(400_000);
  poll_on = 1'b1;
  bring_up(4, 2, 1000, 19_000, 700, 1_000_000, done);
  apb.write(A_CTRL, 32'h0);
  stats_mark_registered();
  void'(registered_llids(llids));
  void'(unregistered_links(200, 2, unregistered));
  stats_plan_faults(llids, 1, 40);
  src.gap_max = 0;

  // Reads of random words while both directions run full
  fork
    begin
      stats_queue_upstream(40, 20, 10, 10);
      stats_downstream(2000, llids, unregistered, 1'b1);
    end
    begin
      wait_cycles(1000);
      while (reads < 2000 || !src.idle() || onu_queued() > 0) begin
        int link = rng.chance(850) ? llids[rng.range(0, llids.size() - 1)] : rng.range(0, 255);
        mib_read(link, rng.range(0, LINK_WORDS - 1), value);
        reads++;
        if (rng.chance(100)) wait_cycles(rng.range(1, 200));
      end
    end
  join
  stats_quiesce(1'b0);
  check_reads("stats_window_bound");
  stats_check_all("stats_window_bound");
  stats_bench_checks("stats_window_bound");
  check(stats_read_wait_max <= HOST_WAIT_MAX, $sformatf("a MIB read waited %0d cycles", stats_read_wait_max));
endtask

// DISPATCH

task automatic run_test_stats(string name, output bit found);
  found = 1'b1;
  case (name)
    "stats_mib": test_stats_mib();
    "stats_snapshot": test_stats_snapshot();
    "stats_back_to_back": test_stats_back_to_back();
    "stats_err_rate": test_stats_err_rate();
    "stats_rst": test_stats_rst();
    "stats_window_bound": test_stats_window_bound();
    default: found = 1'b0;
  endcase
endtask
