module tb_us_sync;
  import bat_pkg::*;
  import bat_us1g_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int RX_RESET_CYCLES = 8;
  localparam int EV_FIRST = EV_BURST_OK;
  localparam int EV_KINDS = 6;  // EV_BURST_OK to EV_COLLISION

  typedef struct {
    int lo;
    int hi;
  } span_t;

  typedef struct {
    int lo;
    int hi;
    llid_t llid;
  } exp_missed_t;

  typedef struct {
    int         out;    // cycle in which its first block leaves
    int         low;    // fewest and most blocks, for a burst whose end is left open
    int         high;
    bit         loose;
    burst_tag_t tag;
    int         first;  // index of its first block in exp_blocks
    int         count;
  } exp_burst_t;

  typedef struct {
    logic [BLK_W-1:0] blk;
    blk_kind_e        kind;
    bit               cw_start;
    bit               burst_start;
    bit               burst_end;
    int               arrived;  // cycle that held its last bit
  } exp_block_t;

  typedef struct {
    win_t win;
    int   index;
  } list_entry_t;

  typedef struct {
    int cycle;
    bit rate_1g;
  } exp_pulse_t;

  typedef struct {
    int    lo;
    int    hi;
    llid_t llid;
    mib_e  cnt;
  } exp_link_t;

  // Two pulses of one event in consecutive cycles, and no other, from cycle lo to hi
  typedef struct {
    int kind;
    int lo;
    int hi;
  } exp_pair_t;

  // A 1G slot that must be on o_arm1g from cycle lo to hi and gone in hi + 1
  typedef struct {
    int        lo;
    int        hi;
    us1g_arm_t arm;
  } exp_arm_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  time_t now;
  logic sweep_busy;
  logic [PMA_W-1:0] pma_data;
  logic pma_sd;
  logic rx_reset;
  logic [LLID_N-1:0] llid_active;
  logic win_valid;
  win_t win;
  logic win_pop;
  logic win_open;
  us_slot_t [SLOTS-1:0] slot;
  burst_tag_t tag;
  logic missed_valid;
  llid_t missed_llid;
  link_evt_t [SYNC_LANES-1:0] link_evt;
  evt_vec_t evt;
  logic rx_rate;
  logic sd_out;
  us1g_arm_t [1:0] arm1g;
  us1g_pcs_evt_t evt1g;

  bat_us_sync u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_now         (now),
      .i_sweep_busy  (sweep_busy),
      .i_pma_data    (pma_data),
      .i_pma_sd      (pma_sd),
      .o_pma_rx_reset(rx_reset),
      .o_pma_rx_rate (rx_rate),
      .o_sd          (sd_out),
      .i_llid_active (llid_active),
      .i_win_valid   (win_valid),
      .i_win         (win),
      .o_win_pop     (win_pop),
      .o_win_open    (win_open),
      .o_slot        (slot),
      .o_tag         (tag),
      .o_arm1g       (arm1g),
      .i_evt1g       (evt1g),
      .o_evt         (evt),
      .o_link_evt    (link_evt)
  );

  // Missed windows are seen on their link event lane
  assign missed_valid = link_evt[SYNC_LANE_MISSED].valid;
  assign missed_llid  = link_evt[SYNC_LANE_MISSED].link;

  always #5 clk = ~clk;

  // EXPECTATIONS
  string data_dir;
  string mode;
  int stim_fd;
  int cycles_total;
  span_t exp_events[EV_KINDS][$];
  span_t ignored[EV_KINDS][$];
  span_t ignored_out[$];
  exp_missed_t exp_missed[$];
  exp_link_t exp_links[SYNC_LANES][$];
  exp_pair_t exp_pairs[$];
  bit lanes_checked;  // lanes 0 and 2 are compared with the expected link events
  exp_pulse_t exp_pulses[$];
  exp_arm_t exp_arms[$];
  bit exp_rate;
  int arms_checked;
  int rate_pulses;
  exp_burst_t exp_bursts[$];
  exp_block_t exp_blocks[$];

  // STATE
  list_entry_t list[$];
  int list_index;
  int bubble;
  int bubble_max;  // cycles the list may take to show its next head
  int cycle;
  bit quiet;
  bit stim_done;
  int errors;
  bit in_burst;
  bit checking;  // the burst now leaving is compared
  exp_burst_t current;
  int block_count;
  int events_seen[EV_KINDS];
  int pulse_cycles[EV_KINDS][$];
  int bursts_checked;
  int blocks_checked;
  int start_latency_min;
  int start_latency_max;
  int block_latency_min;
  int block_latency_max;
  int start_cycle;  // cycle in which the burst now leaving started
  int loose_min;
  int loose_max;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, text);
  endfunction

  // Fields are scanned into locals first, because Verilator cannot scan into struct members.
  function automatic void load_expected();
    int fd;
    string line;
    int kind;
    int lo;
    int hi;
    int out;
    int low;
    int high;
    int loose;
    int count;
    int flags;
    int arrived;
    logic [7:0] llid;
    int disc;
    logic [31:0] tq;
    int fifth;
    int lbit;
    logic [SCR_W-1:0] seed;
    logic [BLK_W-1:0] blk;
    exp_burst_t b;
    exp_block_t k;
    int rate;
    int cancelled;
    logic [31:0] acc_lo;
    logic [31:0] acc_hi;
    logic [31:0] close;
    exp_arm_t a;
    int lane;
    int counter;

    fd = $fopen({data_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", data_dir);
    while ($fgets(line, fd) > 0) begin
      case (line.getc(0))
        "N": void'($sscanf(line, "N %s %d", mode, cycles_total));
        "E": begin
          void'($sscanf(line, "E %d %d %d", kind, lo, hi));
          exp_events[kind-EV_FIRST].push_back('{lo, hi});
        end
        "I": begin
          void'($sscanf(line, "I %d %d %d", kind, lo, hi));
          ignored[kind-EV_FIRST].push_back('{lo, hi});
        end
        "O": begin
          void'($sscanf(line, "O %d %d", lo, hi));
          ignored_out.push_back('{lo, hi});
        end
        "M": begin
          void'($sscanf(line, "M %h %d %d", llid, lo, hi));
          exp_missed.push_back('{lo, hi, llid});
        end
        "V": lanes_checked = 1'b1;
        "J": begin
          void'($sscanf(line, "J %d %d %h %d %d", lane, counter, llid, lo, hi));
          exp_links[lane].push_back('{lo, hi, llid, mib_e'(counter)});
        end
        "D": begin
          void'($sscanf(line, "D %d %d %d", kind, lo, hi));
          exp_pairs.push_back('{kind - EV_FIRST, lo, hi});
        end
        "P": begin
          rate = 0;
          void'($sscanf(line, "P %d %d", lo, rate));
          exp_pulses.push_back('{lo, rate[0]});
        end
        "H": begin
          void'($sscanf(line, "H %d %h %d %d %h %h %h %d %d", kind, llid, disc, cancelled, acc_lo, acc_hi, close, lo,
                        hi));
          a = '{lo: lo, hi: hi, arm: '0};
          a.arm.valid = 1'b1;
          a.arm.id = 2'(kind);
          a.arm.llid = llid;
          a.arm.disc = disc[0];
          a.arm.cancelled = cancelled[0];
          a.arm.acc_lo = acc_lo;
          a.arm.acc_hi = acc_hi;
          a.arm.close = close;
          exp_arms.push_back(a);
        end
        "S": begin
          void'($sscanf(line, "S %d %d %d %d %h %d %h %d %d %h %d", out, low, high, loose, llid, disc, tq, fifth, lbit,
                        seed, count));
          b.out = out;
          b.low = low;
          b.high = high;
          b.loose = loose[0];
          b.tag.llid = llid;
          b.tag.disc = disc[0];
          b.tag.bd_time.tq = tq;
          b.tag.bd_time.fifth = fifth_t'(fifth);
          b.tag.bd_time.lbit = linebit_t'(lbit);
          b.tag.seed = seed;
          b.first = exp_blocks.size();
          b.count = count;
          exp_bursts.push_back(b);
        end
        "K": begin
          void'($sscanf(line, "K %h %d %d %d", blk, kind, flags, arrived));
          k.blk = blk;
          k.kind = blk_kind_e'(kind);
          k.cw_start = flags[2];
          k.burst_start = flags[1];
          k.burst_end = flags[0];
          k.arrived = arrived;
          exp_blocks.push_back(k);
        end
        default: ;
      endcase
    end
    $fclose(fd);
    exp_pulses.sort(p) with (p.cycle);
    $display("tb_us_sync: %s, %0d cycles, %0d bursts and %0d receiver resets expected", mode, cycles_total,
             exp_bursts.size(), exp_pulses.size());
  endfunction

  // STIMULUS
  function automatic void set_cfg(string text);
    int at;
    int mark;
    string name;
    logic [63:0] value;

    at = 2;
    while (at < text.len()) begin
      mark = at;
      while (at < text.len() && text.getc(at) != "=") at++;
      name = text.substr(mark, at - 1);
      at++;
      mark = at;
      while (at < text.len() && text.getc(at) != " " && text.getc(at) != "\n") at++;
      void'($sscanf(text.substr(mark, at - 1), "%h", value));
      at++;
      case (name)
        "laser_on": cfg.laser_on = value[15:0];
        "laser_off": cfg.laser_off = value[15:0];
        "sync_time": cfg.sync_time = value[15:0];
        "guard": cfg.guard = value[15:0];
        "win_tol": cfg.win_tol = value[7:0];
        "bd_tol": cfg.bd_tol = value[3:0];
        "gate_lead": cfg.gate_lead = value[15:0];
        "disc_period": cfg.disc_period = value[31:0];
        "disc_len": cfg.disc_len = value[15:0];
        "onu_timeout": cfg.onu_timeout = value[31:0];
        "ack_len": cfg.ack_len = value[15:0];
        "rx_reset_lead": cfg.rx_reset_lead = value[15:0];
        "us_seed": cfg.us_seed = value[SCR_W-1:0];
        default: $fatal(1, "unknown configuration field %s", name);
      endcase
    end
  endfunction

  function automatic void add_window(string text);
    logic [31:0] start;
    logic [31:0] bd;
    logic [31:0] stop;
    logic [7:0] llid;
    int disc;
    int cancelled;
    list_entry_t entry;

    int rate;
    rate = 0;
    void'($sscanf(text, "W %h %h %h %h %d %d %d", start, bd, stop, llid, disc, cancelled, rate));
    entry.win = '0;
    entry.win.rate_1g = rate[0];
    entry.win.start = start;
    entry.win.bd = bd;
    entry.win.stop = stop;
    entry.win.llid = llid;
    entry.win.disc = disc[0];
    entry.win.cancelled = cancelled[0];
    entry.index = list_index++;
    list.push_back(entry);
  endfunction

  function automatic void cancel_window(string text);
    int index;
    bit found;
    void'($sscanf(text, "X %d", index));
    foreach (list[i]) begin
      if (list[i].index == index) begin
        list[i].win.cancelled = 1'b1;
        found = 1'b1;
      end
    end
    if (!found) fail($sformatf("window %0d was popped before its GATE could be cancelled", index));
  endfunction

  function automatic void set_active(string text);
    logic [7:0] llid;
    int active;
    void'($sscanf(text, "A %h %d", llid, active));
    llid_active[llid] = active[0];
  endfunction

  // A report of the 1G receiver, driven with the next cycle row only
  function automatic void add_report(string text, ref us1g_pcs_evt_t report);
    int kind;
    int id;
    logic [7:0] llid;
    logic [31:0] tq;
    int fifth;
    int ui;
    void'($sscanf(text, "R %d %d %h %h %d %d", kind, id, llid, tq, fifth, ui));
    case (kind)
      0: report.accept = 1'b1;
      1: report.unexpected = 1'b1;
      2: report.dereg = 1'b1;
      3: report.cut = 1'b1;
      4: report.collision = 1'b1;
      5: report.burst_end = 1'b1;
      default: $fatal(1, "unknown 1G report kind %0d", kind);
    endcase
    report.id = 2'(id);
    report.llid = llid;
    report.arrival.tq = tq;
    report.arrival.fifth = fifth_t'(fifth);
    report.arrival.ui = ui_t'(ui);
  endfunction

  // Reads commands up to the next cycle row and drives that row
  task automatic drive_row();
    string line;
    int reset_n;
    int sweep;
    int sd;
    logic [31:0] tq;
    int fifth;
    logic [PMA_W-1:0] data;
    us1g_pcs_evt_t report;

    report = '0;

    forever begin
      if (stim_done || $fgets(line, stim_fd) <= 0 || line.getc(0) == "Q") begin
        stim_done = 1'b1;
        return;
      end
      case (line.getc(0))
        "G": set_cfg(line);
        "W": add_window(line);
        "X": cancel_window(line);
        "A": set_active(line);
        "R": add_report(line, report);
        "L": break;
        default: $fatal(1, "cannot read stimulus line: %s", line);
      endcase
    end

    void'($sscanf(line, "L %d %d %d %h %d %h", reset_n, sweep, sd, tq, fifth, data));
    rst_n <= reset_n[0];
    sweep_busy <= sweep[0];
    pma_sd <= sd[0];
    now.tq <= tq;
    now.fifth <= fifth_t'(fifth);
    pma_data <= data;
    evt1g <= report;
  endtask

  // The list is bat_grant's RAM FIFO, which may show the next head a cycle or two after a pop.
  function automatic void update_list();
    if (!rst_n) begin
      list.delete();
      bubble = 0;
    end else if (win_pop && win_valid) begin
      void'(list.pop_front());
      bubble = $urandom_range(0, bubble_max);
    end else if (bubble > 0) begin
      bubble--;
    end
  endfunction

  task automatic drive_list();
    win_valid <= list.size() > 0 && bubble == 0;
    win <= list.size() > 0 ? list[0].win : win_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endtask

  // CHECKS
  function automatic string event_name(int k);
    evt_e e;
    e = evt_e'(k + EV_FIRST);
    return e.name();
  endfunction

  function automatic bit inside_span(span_t spans[$], int at);
    foreach (spans[i]) if (spans[i].lo <= at && at <= spans[i].hi) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_events();
    int k;
    for (int n = 0; n < EV_N; n++) begin
      if (evt[n] !== 1'b0 && (n < EV_FIRST || n >= EV_FIRST + EV_KINDS))
        fail($sformatf("event %0d does not belong to the burst receiver", n));
    end
    for (k = 0; k < EV_KINDS; k++) begin
      while (exp_events[k].size() > 0 && exp_events[k][0].hi < cycle) begin
        fail($sformatf("event %s expected in cycles %0d to %0d did not come", event_name(k),
                       exp_events[k][0].lo, exp_events[k][0].hi));
        void'(exp_events[k].pop_front());
      end
      if (evt[k+EV_FIRST] === 1'b0) continue;
      events_seen[k]++;
      if (evt[k+EV_FIRST] !== 1'b1) begin
        fail($sformatf("event %s is unknown", event_name(k)));
        continue;
      end
      pulse_cycles[k].push_back(cycle);
      if (inside_span(ignored[k], cycle)) continue;
      else if (exp_events[k].size() > 0 && exp_events[k][0].lo <= cycle) void'(exp_events[k].pop_front());
      else fail($sformatf("event %s was not expected", event_name(k)));
    end
  endfunction

  function automatic void check_missed();
    while (exp_missed.size() > 0 && exp_missed[0].hi < cycle) begin
      fail($sformatf("missed-window event for LLID %0d expected in cycles %0d to %0d did not come", exp_missed[0].llid,
                     exp_missed[0].lo, exp_missed[0].hi));
      void'(exp_missed.pop_front());
    end
    if (missed_valid === 1'b0) return;
    if (missed_valid !== 1'b1) fail("missed-window event is unknown");
    else if (exp_missed.size() == 0 || exp_missed[0].lo > cycle)
      fail($sformatf("missed-window event for LLID %0d was not expected", missed_llid));
    else begin
      if (missed_llid !== exp_missed[0].llid)
        fail($sformatf("missed-window event LLID is %0d, expected %0d", missed_llid, exp_missed[0].llid));
      void'(exp_missed.pop_front());
    end
  endfunction

  function automatic void check_lanes();
    int lane;
    int port;
    exp_link_t want;
    for (int n = 0; n < 2; n++) begin
      lane = n == 0 ? SYNC_LANE_DELIM : SYNC_LANE_CUT;
      while (exp_links[lane].size() > 0 && exp_links[lane][0].hi < cycle) begin
        fail($sformatf("link lane %0d event for LLID %0d expected in cycles %0d to %0d did not come", lane,
                       exp_links[lane][0].llid, exp_links[lane][0].lo, exp_links[lane][0].hi));
        void'(exp_links[lane].pop_front());
      end
      if (link_evt[lane].valid === 1'b0) continue;
      if (link_evt[lane].valid !== 1'b1) begin
        fail($sformatf("link lane %0d valid is unknown", lane));
        continue;
      end
      if (exp_links[lane].size() == 0 || exp_links[lane][0].lo > cycle) begin
        fail($sformatf("link lane %0d event for LLID %0d was not expected", lane, link_evt[lane].link));
        continue;
      end
      want = exp_links[lane].pop_front();
      if (link_evt[lane].link !== want.llid || link_evt[lane].cnt !== want.cnt || link_evt[lane].inc !== 3'd1)
        fail($sformatf("link lane %0d event is LLID %0d counter %0d by %0d, expected LLID %0d counter %0d by 1", lane,
                       link_evt[lane].link, link_evt[lane].cnt, link_evt[lane].inc, want.llid, want.cnt));
      port = want.cnt == MIB_BURST_CUT ? EV_BURST_CUT : want.cnt == MIB_BURST_DEREG ? EV_BURST_DEREG : EV_BURST_OK;
      if (evt[port] !== 1'b1) fail($sformatf("link lane %0d event without its port event", lane));
    end
  endfunction

  function automatic void check_pair(exp_pair_t want);
    int seen[$];
    foreach (pulse_cycles[want.kind][i])
      if (want.lo <= pulse_cycles[want.kind][i] && pulse_cycles[want.kind][i] <= want.hi)
        seen.push_back(pulse_cycles[want.kind][i]);
    if (seen.size() != 2 || seen[1] != seen[0] + 1)
      fail($sformatf("%0d %s pulses in cycles %0d to %0d%s, expected two in consecutive cycles", seen.size(),
                     event_name(want.kind), want.lo, want.hi,
                     seen.size() == 2 ? $sformatf(" (%0d and %0d)", seen[0], seen[1]) : ""));
  endfunction

  // The rate register takes the rate of each window in the cycle its pulse rises
  function automatic void check_rx_reset();
    bit expected;
    while (exp_pulses.size() > 0 && exp_pulses[0].cycle + RX_RESET_CYCLES <= cycle) void'(exp_pulses.pop_front());
    expected = exp_pulses.size() > 0 && exp_pulses[0].cycle <= cycle;
    if (exp_pulses.size() > 0 && exp_pulses[0].cycle == cycle) begin
      if (exp_pulses[0].rate_1g != exp_rate) rate_pulses++;
      exp_rate = exp_pulses[0].rate_1g;
    end
    if (rx_reset !== expected)
      fail($sformatf("o_pma_rx_reset is %b, expected %b%s", rx_reset, expected,
                     exp_pulses.size() > 0 ? $sformatf(" (next pulse from cycle %0d)", exp_pulses[0].cycle) : ""));
    if (rx_rate !== exp_rate) fail($sformatf("o_pma_rx_rate is %b, expected %b", rx_rate, exp_rate));
  endfunction

  function automatic bit arm_shown(us1g_arm_t want, int closed_from);
    for (int s = 0; s < 2; s++) begin
      if (arm1g[s].valid === 1'b1 && arm1g[s].id == want.id && arm1g[s].close == want.close) begin
        if (arm1g[s].llid !== want.llid || arm1g[s].disc !== want.disc || arm1g[s].cancelled !== want.cancelled
            || arm1g[s].acc_lo !== want.acc_lo || arm1g[s].acc_hi !== want.acc_hi)
          fail($sformatf("1G slot %0d shows LLID %0d disc %b cancelled %b span %0d to %0d, expected %0d %b %b %0d to %0d",
                         want.id, arm1g[s].llid, arm1g[s].disc, arm1g[s].cancelled, arm1g[s].acc_lo, arm1g[s].acc_hi,
                         want.llid, want.disc, want.cancelled, want.acc_lo, want.acc_hi));
        if (!want.disc && arm1g[s].active !== llid_active[want.llid])
          fail($sformatf("1G slot %0d active is %b", want.id, arm1g[s].active));
        if (arm1g[s].closed !== (cycle >= closed_from))
          fail($sformatf("1G slot %0d closed is %b, expected from cycle %0d", want.id, arm1g[s].closed, closed_from));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_arms();
    int n;
    n = 0;
    for (int s = 0; s < 2; s++) begin
      if ($isunknown(arm1g[s].valid)) fail($sformatf("o_arm1g[%0d].valid is unknown", s));
      else if (arm1g[s].valid) n++;
    end
    if (arm1g[1].valid === 1'b1 && arm1g[0].valid !== 1'b1) fail("o_arm1g[1] valid without o_arm1g[0]");
    foreach (exp_arms[i]) begin
      if (exp_arms[i].lo <= cycle && cycle <= exp_arms[i].hi) begin
        if (!arm_shown(exp_arms[i].arm, exp_arms[i].hi - 4))
          fail($sformatf("1G slot %0d (limit %0d) is not on o_arm1g, expected in cycles %0d to %0d", exp_arms[i].arm.id,
                         exp_arms[i].arm.close, exp_arms[i].lo, exp_arms[i].hi));
        else arms_checked++;
      end else if (cycle == exp_arms[i].hi + 1 && arm_shown(exp_arms[i].arm, exp_arms[i].hi - 4)) begin
        fail($sformatf("1G slot %0d (limit %0d) is still on o_arm1g after cycle %0d", exp_arms[i].arm.id,
                       exp_arms[i].arm.close, exp_arms[i].hi));
      end
    end
    while (exp_arms.size() > 0 && exp_arms[0].hi + 1 < cycle) void'(exp_arms.pop_front());
  endfunction

  function automatic void start_burst(int s);
    int latency;
    checking = !inside_span(ignored_out, cycle);
    in_burst = 1'b1;
    block_count = 0;
    start_cycle = cycle;
    if (!checking) return;
    while (exp_bursts.size() > 0 && exp_bursts[0].out < cycle) begin
      fail($sformatf("burst expected to start in cycle %0d did not leave", exp_bursts[0].out));
      void'(exp_bursts.pop_front());
    end
    if (exp_bursts.size() == 0 || exp_bursts[0].out > cycle) begin
      fail($sformatf("a burst that was not expected leaves in slot %0d (tag LLID %0d)", s, tag.llid));
      checking = 1'b0;
      return;
    end
    current = exp_bursts.pop_front();
    bursts_checked++;
    if (tag !== current.tag)
      fail($sformatf("tag LLID %0d disc %b time %0d.%0d.%0d seed %h, expected LLID %0d disc %b time %0d.%0d.%0d seed %h",
                     tag.llid, tag.disc, tag.bd_time.tq, tag.bd_time.fifth, tag.bd_time.lbit, tag.seed,
                     current.tag.llid, current.tag.disc, current.tag.bd_time.tq, current.tag.bd_time.fifth,
                     current.tag.bd_time.lbit, current.tag.seed));
    latency = cycle - exp_blocks[current.first].arrived;
    if (latency < start_latency_min) start_latency_min = latency;
    if (latency > start_latency_max) start_latency_max = latency;
  endfunction

  function automatic void check_block(int s);
    exp_block_t e;
    us_slot_t got;
    int latency;
    bit last;

    got = slot[s];
    e = exp_blocks[current.first+block_count];
    last = got.burst_end;
    if (cycle != start_cycle + block_count / 2 || s != block_count % 2)
      fail($sformatf("burst %0d block %0d leaves in cycle %0d slot %0d, expected cycle %0d slot %0d", bursts_checked,
                     block_count, cycle, s, start_cycle + block_count / 2, block_count % 2));
    if (got.blk !== e.blk)
      fail($sformatf("burst %0d block %0d is %h, expected %h", bursts_checked, block_count, got.blk, e.blk));
    if (got.cw_start !== e.cw_start || got.burst_start !== e.burst_start)
      fail($sformatf("burst %0d block %0d cw_start %b burst_start %b, expected %b %b", bursts_checked, block_count,
                     got.cw_start, got.burst_start, e.cw_start, e.burst_start));
    if (!current.loose) begin
      if (got.kind !== e.kind || got.burst_end !== e.burst_end)
        fail($sformatf("burst %0d block %0d kind %s burst_end %b, expected %s %b", bursts_checked, block_count,
                       got.kind.name(), got.burst_end, e.kind.name(), e.burst_end));
    end else if (last) begin
      if (block_count + 1 < current.low || block_count + 1 > current.high)
        fail($sformatf("truncated burst %0d ends after %0d blocks, expected %0d to %0d", bursts_checked,
                       block_count + 1, current.low, current.high));
      if (got.kind === BK_PARITY && (block_count + 1) % CW_BLKS != 0)
        fail($sformatf("truncated burst %0d ends inside the parity of a codeword", bursts_checked));
      if (block_count + 1 < loose_min) loose_min = block_count + 1;
      if (block_count + 1 > loose_max) loose_max = block_count + 1;
    end else begin
      if (got.kind !== e.kind)
        fail($sformatf("truncated burst %0d block %0d kind %s, expected %s", bursts_checked, block_count,
                       got.kind.name(), e.kind.name()));
      if (block_count + 1 >= current.high)
        fail($sformatf("truncated burst %0d runs past %0d blocks", bursts_checked, current.high));
    end
    latency = cycle - e.arrived;
    if (latency < block_latency_min) block_latency_min = latency;
    if (latency > block_latency_max) block_latency_max = latency;
    blocks_checked++;
    block_count++;
    if (block_count >= current.count && !last) begin
      fail($sformatf("burst %0d leaves more blocks than expected", bursts_checked));
      checking = 1'b0;
    end
  endfunction

  function automatic void check_slots();
    for (int s = 0; s < SLOTS; s++) begin
      if ($isunknown(slot[s].valid)) begin
        fail($sformatf("o_slot[%0d].valid is unknown", s));
        continue;
      end
      if (!slot[s].valid) continue;
      if (slot[s].burst_start) begin
        if (in_burst) fail($sformatf("burst_start in slot %0d inside a burst", s));
        start_burst(s);
      end else if (!in_burst) begin
        fail($sformatf("block in slot %0d outside a burst", s));
        continue;
      end
      if (checking) check_block(s);
      if (slot[s].burst_end) in_burst = 1'b0;
    end
    while (!in_burst && exp_bursts.size() > 0 && exp_bursts[0].out < cycle) begin
      fail($sformatf("burst expected to start in cycle %0d did not leave", exp_bursts[0].out));
      void'(exp_bursts.pop_front());
    end
  endfunction

  function automatic void check_quiet();
    for (int s = 0; s < SLOTS; s++) if (slot[s].valid !== 1'b0) fail($sformatf("o_slot[%0d] valid in reset", s));
    if (evt !== '0) fail("o_evt not zero in reset");
    if (missed_valid !== 1'b0) fail("missed-window event in reset");
    if (rx_reset !== 1'b0) fail("o_pma_rx_reset in reset");
    if (rx_rate !== 1'b0) fail("o_pma_rx_rate in reset");
    if (arm1g[0].valid !== 1'b0 || arm1g[1].valid !== 1'b0) fail("o_arm1g valid in reset");
    exp_rate = 1'b0;
  endfunction

  // CLOCK
  // A reset row takes effect at the end of its cycle, so the outputs go quiet from the next one.
  always @(posedge clk) begin
    if (cycle >= 0 && !stim_done) begin
      if (quiet) check_quiet();
      else begin
        check_events();
        check_missed();
        if (lanes_checked) check_lanes();
        check_rx_reset();
        check_arms();
        check_slots();
      end
      if (!rst_n) begin
        if (in_burst && checking) fail("reset inside a burst that is being checked");
        in_burst = 1'b0;
        checking = 1'b0;
      end
      quiet = !rst_n;
    end
    if (cycle >= 0) update_list();
    cycle++;
    if (cycle >= 0) begin
      drive_row();
      drive_list();
    end
  end

  // REPORT
  function automatic void report();
    $display("RESULT: bursts accepted %0d missed %0d unexpected %0d cut %0d discarded %0d collisions %0d",
             events_seen[0], events_seen[1], events_seen[2], events_seen[3], events_seen[4], events_seen[5]);
    if (bursts_checked > 0) begin
      $display("RESULT: first block of a burst leaves %0d to %0d cycles after its last bit arrived",
               start_latency_min, start_latency_max);
      $display("RESULT: any block leaves %0d to %0d cycles after its last bit arrived", block_latency_min,
               block_latency_max);
    end
    if (rate_pulses > 0 || arms_checked > 0)
      $display("RESULT: %0d pulses changed the rate, 1G slots checked in %0d cycles", rate_pulses, arms_checked);
    if (loose_max > 0)
      $display("RESULT: bursts truncated by a later delimiter end after %0d to %0d blocks", loose_min, loose_max);
  endfunction

  initial begin
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "+data_dir= is required");
    if (!$value$plusargs("list_bubble=%d", bubble_max)) bubble_max = 2;
    load_expected();
    stim_fd = $fopen({data_dir, "/stim.txt"}, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s/stim.txt", data_dir);

    cfg = '0;
    now = '0;
    sweep_busy = 1'b1;
    pma_data = '0;
    pma_sd = 1'b0;
    llid_active = '1;
    win_valid = 1'b0;
    win = '0;
    evt1g = '0;
    cycle = -RESET_CYCLES - 1;
    start_latency_min = 1 << 30;
    start_latency_max = -1;
    block_latency_min = 1 << 30;
    block_latency_max = -1;
    loose_min = 1 << 30;
    loose_max = 0;

    // The cycle watchdog: the stimulus has a fixed length, and the run may not outlast it.
    fork
      wait (stim_done);
      begin
        repeat (cycles_total + RESET_CYCLES + 10) @(posedge clk);
        $fatal(1, "watchdog: the stimulus did not end after %0d cycles", cycles_total);
      end
    join_any
    disable fork;

    for (int k = 0; k < EV_KINDS; k++)
      if (exp_events[k].size() > 0)
        fail($sformatf("%0d %s events never came, the first expected from cycle %0d", exp_events[k].size(),
                       event_name(k), exp_events[k][0].lo));
    if (exp_missed.size() > 0) fail($sformatf("%0d missed-window reports never came", exp_missed.size()));
    foreach (exp_links[lane])
      if (exp_links[lane].size() > 0)
        fail($sformatf("%0d link lane %0d events never came", exp_links[lane].size(), lane));
    foreach (exp_pairs[i]) check_pair(exp_pairs[i]);
    if (exp_arms.size() > 0) fail($sformatf("%0d 1G slots were never checked to their end", exp_arms.size()));
    if (exp_bursts.size() > 0)
      fail($sformatf("%0d bursts never left, the first expected in cycle %0d", exp_bursts.size(),
                     exp_bursts[0].out));
    if (in_burst) fail("the last burst never ended");
    if (list.size() > 0) fail($sformatf("%0d windows were never popped", list.size()));
    report();
    $display("tb_us_sync: %0d bursts and %0d blocks checked, %0d errors", bursts_checked, blocks_checked, errors);
    if (errors > 0) $error("tb_us_sync: FAILED");
    $finish;
  end

endmodule
