// Unit testbench of bat_stats: per-link events at the worst-case rates, MIB reads, snapshot and clear.
module tb_stats
  import bat_pkg::*;
#(
    // With the 1G path, lane 3 carries events as well
    parameter bit US1G_EN = 1'b0
);

  // Unit limits the checks rely on
  localparam int SLOW_WAIT = 6;  // longest queue wait of a slow lane
  localparam int ACK_MAX = 4;  // request to answer of a MIB read
  localparam int SNAP_MAX = 12;  // command to BUSY low of a snapshot

  // Lane spacing at the stated worst-case rates, cycles between pulses
  localparam int GAP_DS_SENT = 2;
  localparam int LONG_FRAME_BLOCKS = 10;  // shortest client frame with /T/, /S/ block to /T/ block
  localparam int GAP_US_FRAME = 4;
  localparam int GAP_SYNC = 6;
  localparam int GAP_US_1G = 8;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  time_t now;
  logic sweep_busy;
  llid_t sweep_addr;

  bat_time u_time (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_now       (now),
      .o_sweep_busy(sweep_busy),
      .o_sweep_addr(sweep_addr)
  );

  evt_vec_t evt;
  logic [4:0] sym_corr;
  logic [1:0] code_count;
  logic cnt_clear;
  logic [EV_N-1:0][31:0] counts;
  logic [31:0] sym_count;
  link_evt_t [DS_LANES-1:0] ds_link;
  link_evt_t [US_LANES-1:0] us_link;
  link_evt_t [SYNC_LANES-1:0] sync_link;
  link_evt_t grant_link;
  logic cmd_valid;
  stats_cmd_t cmd;
  stats_status_t status;
  logic [MIB_N-1:0][31:0] snap;
  logic host_valid;
  stats_host_t host;
  logic host_ack;
  logic [31:0] host_rdata;

  logic [4:0][31:0] counts_1g;

  bat_stats #(
      .US1G_EN(US1G_EN)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_sweep_busy(sweep_busy),
      .i_sweep_addr(sweep_addr),
      .i_evt       (evt),
      .i_sym_corr  (sym_corr),
      .i_code_count(code_count),
      .i_cnt_clear (cnt_clear),
      .o_counts    (counts),
      .o_sym_count (sym_count),
      .i_evt1g     ('0),
      .i_code_err  ('0),
      .i_fec1g_evt ('0),
      .i_sym1g     ('0),
      .o_counts_1g (counts_1g),
      .i_ds_link   (ds_link),
      .i_us_link   (us_link),
      .i_sync_link (sync_link),
      .i_grant_link(grant_link),
      .i_cmd_valid (cmd_valid),
      .i_cmd       (cmd),
      .o_status    (status),
      .o_snap      (snap),
      .i_host_valid(host_valid),
      .i_host      (host),
      .o_host_ack  (host_ack),
      .o_host_rdata(host_rdata)
  );

  // RANDOM NUMBERS
  logic [63:0] rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  // MODEL
  // Every counted event is kept with its cycle, so a read can be bounded by
  // the events before it and a clear can sort them by its own timing.
  typedef enum int {
    REC_LIVE,
    REC_WIPED,
    REC_EITHER  // met a clear of its link, may land on either side
  } rec_state_e;

  typedef struct {
    longint     at;
    longint     amount;
    bit         fast;
    rec_state_e state;
  } rec_t;

  rec_t recs[int][$];  // key link * 32 + k, octets under the LO word
  longint snap_sum[int];
  longint clear_at[$];  // cycles of the CLEAR_ALL commands since the reset
  longint cycle;
  int errors;
  longint events;
  int reads;
  int snapshots;
  int clears;
  int max_ack;

  always @(posedge clk) cycle++;

  function automatic int key(input int link, input int k);
    return link * MIB_WORDS + k;
  endfunction

  function automatic bit is_octets(input int k);
    return k == MIB_DS_OCTETS_LO || k == MIB_US_OCTETS_LO;
  endfunction

  function automatic longint wrap_of(input int k);
    return is_octets(k) ? (longint'(1) << 48) : (longint'(1) << 32);
  endfunction

  task automatic record(input int link, input int k, input longint amount, input bit fast,
                        input longint at);
    rec_t r;
    r.at = at;
    r.amount = amount;
    r.fast = fast;
    r.state = REC_LIVE;
    recs[key(link, k)].push_back(r);
    events++;
  endtask

  task automatic model_reset();
    recs.delete();
    snap_sum.delete();
    clear_at.delete();
  endtask

  // CLEAR_ALL reaches link n in the (n + 2)th cycle after the command. An
  // event whose operation comes before that is wiped, and one pulsed in the
  // cycle before it or later is kept. A slow lane's queue puts some between.
  function automatic rec_state_e rec_state(input rec_t r, input int link);
    longint reach;
    rec_state_e state;
    state = REC_LIVE;
    foreach (clear_at[j]) begin
      reach = clear_at[j] + 1 + longint'(link);
      if (r.at <= (r.fast ? reach - 3 : reach - 4 - SLOW_WAIT)) return REC_WIPED;
      if (r.at < reach - 1) state = REC_EITHER;
    end
    return state;
  endfunction

  // Count range of counter k of a link: events up to each limit that are
  // not wiped, less what snapshots took. Events up to each late limit and
  // events that met a clear may add.
  task automatic expect_range(input int link, input int k, input longint fast_until,
                              input longint slow_until, input longint fast_late,
                              input longint slow_late, output longint lo, output longint hi);
    int idx;
    idx = key(link, k);
    lo  = 0;
    hi  = 0;
    if (recs.exists(idx)) begin
      for (int i = 0; i < recs[idx].size(); i++) begin
        recs[idx][i].state = rec_state(recs[idx][i], link);
        if (recs[idx][i].state == REC_WIPED) continue;
        if (recs[idx][i].at <= (recs[idx][i].fast ? fast_until : slow_until)) begin
          if (recs[idx][i].state == REC_LIVE) lo += recs[idx][i].amount;
          hi += recs[idx][i].amount;
        end else if (recs[idx][i].at <= (recs[idx][i].fast ? fast_late : slow_late)) begin
          hi += recs[idx][i].amount;
        end
      end
    end
    if (snap_sum.exists(idx)) begin
      lo -= snap_sum[idx];
      hi -= snap_sum[idx];
    end
  endtask

  function automatic bit in_range(input longint value, input longint lo, input longint hi,
                                  input longint wrap);
    longint span;
    span = hi - lo;
    return ((value - lo) % wrap + wrap) % wrap <= span;
  endfunction

  // EVENT SOURCES
  typedef enum int {
    LINKS_ALL,  // any of the 256 links
    LINKS_FEW   // two links, so one link repeats on consecutive cycles
  } link_mode_e;

  link_mode_e link_mode;
  int fast_pct;
  int slow_pct;
  bit traffic_on;
  bit sent_frames;  // sent lane paced by frame blocks, not by GAP_DS_SENT
  int sent_block;  // blocks to the next terminating block
  bit sent_tight;  // the last one was a /T/, so an errored frame can end 2 blocks on
  int sent_runs[4];  // cycles that end a run of 1, 2, 3 or more sent events
  int sent_run;
  int gap_ds_sent;
  int gap_us_outcome;
  int gap_us_deliver;
  int gap_us_1g;
  int lane_1g_code;  // coding drops sent on lane 3
  int lane_1g_events;
  bit share_code_links;  // lane 3 coding drops on the link of lane 0 in the same cycle
  int gap_sync[SYNC_LANES];
  llid_t few[2];

  function automatic llid_t pick_link();
    if (link_mode == LINKS_FEW) return few[rnd()%2];
    return llid_t'(rnd());
  endfunction

  function automatic link_evt_t one(input mib_e cnt, input int inc);
    link_evt_t e;
    e = '0;
    e.valid = 1'b1;
    e.link = pick_link();
    e.cnt = cnt;
    e.inc = 3'(inc);
    return e;
  endfunction

  // Sent lane at the frame rules' worst case, two blocks a cycle. Errored
  // frames of an /S/ block and an error block end every 3 blocks. Now and
  // then a shortest good frame ends with /T/ in lanes 0 to 3, and the next
  // errored frame then ends 2 blocks after it.
  task automatic drive_sent_frames();
    bit fire;
    fire = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      sent_block--;
      if (sent_block == 0) begin
        fire = 1'b1;
        if (sent_tight) begin
          sent_block = 2;
          sent_tight = 1'b0;
        end else if (rnd() % 6 == 0) begin
          sent_block = LONG_FRAME_BLOCKS + int'(rnd() % 3);
          sent_tight = 1'b1;
        end else sent_block = 3;
      end
    end
    if (fire) begin
      ds_link[DS_LANE_SENT] = one(MIB_DS_FRAMES, 1);
      ds_link[DS_LANE_SENT].bytes = FRAME_BYTES_W'(rnd() % (FRAME_MAX + 1));
      sent_run++;
    end else if (sent_run != 0) begin
      sent_runs[sent_run > 3 ? 3 : sent_run-1]++;
      sent_run = 0;
    end
  endtask

  // Pulses change one time unit after an edge and count at the next edge
  task automatic drive_cycle();
    mib_e outcome[9] = '{
        MIB_US_CRC8_DROP,
        MIB_US_LLID_DROP,
        MIB_US_FCS_DROP,
        MIB_US_FEC_MARKED,
        MIB_US_OVERFLOW_DROP,
        MIB_MPCP_REPORT,
        MIB_MPCP_REG_REQ,
        MIB_MPCP_REG_ACK,
        MIB_MPCP_DROP
    };
    ds_link = '0;
    us_link = '0;
    sync_link = '0;
    grant_link = '0;
    gap_ds_sent++;
    gap_us_outcome++;
    gap_us_deliver++;
    gap_us_1g++;
    for (int lane = 0; lane < SYNC_LANES; lane++) gap_sync[lane]++;
    if (!traffic_on) return;

    if (rnd() % 100 < fast_pct) begin
      ds_link[DS_LANE_INGRESS] = one(mib_e'(MIB_DS_UNREG_DROP + rnd() % 5), 1);
    end
    if (sent_frames) drive_sent_frames();
    else if (gap_ds_sent >= GAP_DS_SENT && rnd() % 100 < slow_pct) begin
      ds_link[DS_LANE_SENT] = one(MIB_DS_FRAMES, 1);
      ds_link[DS_LANE_SENT].bytes = FRAME_BYTES_W'(FRAME_MIN + rnd() % (FRAME_MAX - FRAME_MIN + 1));
      gap_ds_sent = 0;
    end
    if (rnd() % 100 < fast_pct) us_link[US_LANE_CODE] = one(MIB_US_CODE_DROP, 1 + rnd() % 3);
    if (gap_us_outcome >= GAP_US_FRAME && rnd() % 100 < slow_pct) begin
      us_link[US_LANE_OUTCOME] = one(outcome[rnd()%9], 1);
      gap_us_outcome = 0;
    end
    if (gap_us_deliver >= GAP_US_FRAME && rnd() % 100 < slow_pct) begin
      us_link[US_LANE_DELIVER] = one(MIB_US_FRAMES, 1);
      us_link[US_LANE_DELIVER].bytes = FRAME_BYTES_W'(FRAME_MIN + rnd() % (FRAME_MAX - FRAME_MIN + 1));
      us_link[US_LANE_DELIVER].marked = rnd() % 4 == 0;
      gap_us_deliver = 0;
    end
    // The 1G lane joins coding drops into one event of 1 to 7
    if (US1G_EN && gap_us_1g >= GAP_US_1G && rnd() % 100 < slow_pct) begin
      if (rnd() % 2 == 0) begin
        us_link[US_LANE_1G] = one(MIB_US_CODE_DROP, 1 + rnd() % 7);
        if (share_code_links && us_link[US_LANE_CODE].valid) us_link[US_LANE_1G].link = us_link[US_LANE_CODE].link;
        lane_1g_code++;
      end else begin
        us_link[US_LANE_1G] = one(outcome[rnd()%9], 1);
      end
      lane_1g_events++;
      gap_us_1g = 0;
    end
    for (int lane = 0; lane < SYNC_LANES; lane++) begin
      if (gap_sync[lane] >= GAP_SYNC && rnd() % 100 < slow_pct) begin
        case (lane)
          SYNC_LANE_DELIM:  sync_link[lane] = one(rnd() % 3 == 0 ? MIB_BURST_DEREG : MIB_BURST_OK, 1);
          SYNC_LANE_MISSED: sync_link[lane] = one(MIB_BURST_MISSED, 1);
          default:          sync_link[lane] = one(MIB_BURST_CUT, 1);
        endcase
        gap_sync[lane] = 0;
      end
    end
    if (rnd() % 100 < fast_pct) grant_link = one(MIB_GRANTS, 1);
  endtask

  task automatic record_lane(input link_evt_t e, input bit fast, input longint at);
    if (!e.valid) return;
    record(int'(e.link), int'(e.cnt), longint'(e.inc), fast, at);
    if (e.cnt == MIB_DS_FRAMES) record(int'(e.link), MIB_DS_OCTETS_LO, longint'(e.bytes), fast, at);
    if (e.cnt == MIB_US_FRAMES) record(int'(e.link), MIB_US_OCTETS_LO, longint'(e.bytes), fast, at);
    if (e.marked) record(int'(e.link), MIB_US_FEC_MARKED, 1, fast, at);
  endtask

  // PORT COUNTERS
  // Checked every cycle against their own model, clears included
  logic [31:0] port_model[EV_N];
  logic [31:0] sym_model;
  int code_clears;  // clears that met coding drops

  task automatic drive_port();
    evt = '0;
    code_count = '0;
    if (traffic_on) begin
      for (int n = 0; n < EV_N; n++) evt[n] = rnd() % 100 < 20;
      code_count = 2'(rnd() % 4);
    end
    sym_corr  = evt[EV_FEC_CW_CORR] ? 5'(1 + rnd() % RS_T) : '0;
    cnt_clear = traffic_on && rnd() % 200 == 0;
  endtask

  // US_CODE_DROP takes the amount and never its event bit
  task automatic model_port();
    int amount;
    for (int n = 0; n < EV_N; n++) begin
      amount = n == EV_US_CODE_DROP ? int'(code_count) : int'(evt[n]);
      if (!rst_n) port_model[n] = '0;
      else if (cnt_clear) port_model[n] = 32'(amount);
      else port_model[n] = port_model[n] + 32'(amount);
    end
    if (rst_n && cnt_clear && code_count != '0) code_clears++;
    if (!rst_n) sym_model = '0;
    else if (cnt_clear) sym_model = evt[EV_FEC_CW_CORR] ? 32'(sym_corr) : '0;
    else if (evt[EV_FEC_CW_CORR]) sym_model = sym_model + 32'(sym_corr);
  endtask

  always begin
    @(posedge clk);
    model_port();
    #1;
    for (int n = 0; n < EV_N; n++) begin
      if (counts[n] !== port_model[n]) begin
        errors++;
        $display("ERROR tb_stats: port counter %0d is %0d, expected %0d", n, counts[n], port_model[n]);
      end
    end
    if (sym_count !== sym_model) begin
      errors++;
      $display("ERROR tb_stats: corrected symbols %0d, expected %0d", sym_count, sym_model);
    end
    drive_port();
  end

  // Events of a cycle in reset or in the sweep are not counted
  always begin
    @(posedge clk);
    #1;
    drive_cycle();
    if (rst_n && !sweep_busy) begin
      for (int lane = 0; lane < DS_LANES; lane++) record_lane(ds_link[lane], lane == DS_LANE_INGRESS, cycle + 1);
      for (int lane = 0; lane < US_LANES; lane++) record_lane(us_link[lane], lane == US_LANE_CODE, cycle + 1);
      for (int lane = 0; lane < SYNC_LANES; lane++) record_lane(sync_link[lane], 1'b0, cycle + 1);
      record_lane(grant_link, 1'b1, cycle + 1);
    end
  end

  // HOST
  // Requests follow the window engine's pace: a new one starts no sooner
  // than three cycles after the last answer.
  task automatic mib_read(input int link, input int k, output logic [31:0] value,
                          output longint asked);
    int waited;
    host_valid = 1'b1;
    host = '{link: llid_t'(link), cnt: 5'(k)};
    asked = cycle + 1;
    waited = 0;
    do begin
      @(posedge clk);
      #1;
      waited++;
    end while (!host_ack && waited < 4 * ACK_MAX);
    value = host_rdata;
    if (!host_ack) begin
      errors++;
      $display("ERROR tb_stats: MIB read of link %0d word %0d not answered", link, k);
    end
    if (waited > max_ack) max_ack = waited;
    @(posedge clk);
    #1;
    host_valid = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    reads++;
  endtask

  // A read under traffic holds every event well before it and none after it.
  // A fast event is in it exactly when its operation writes before the read
  // leaves stage 1, and a slow one may wait in its queue.
  task automatic check_read_bounds(input int link, input int k);
    logic [31:0] value;
    longint asked;
    longint lo;
    longint hi;
    int base_k;
    base_k = (k == MIB_DS_OCTETS_HI) ? MIB_DS_OCTETS_LO : (k == MIB_US_OCTETS_HI) ? MIB_US_OCTETS_LO : k;
    mib_read(link, k, value, asked);
    if (k >= MIB_N) begin
      if (value != '0) begin
        errors++;
        $display("ERROR tb_stats: word %0d of link %0d reads %0h", k, link, value);
      end
      return;
    end
    expect_range(link, base_k, asked - 3, asked - 4 - SLOW_WAIT, asked - 3, asked - 4, lo, hi);
    if (base_k != k) begin
      lo = lo >> 32;
      hi = hi >> 32;
    end
    if (!in_range(longint'(value), lo, hi, longint'(1) << 32)) begin
      errors++;
      $display("ERROR tb_stats: MIB[%0d][%0d] read %0d at cycle %0d, expected %0d to %0d", link, k,
               value, asked, lo, hi);
    end
  endtask

  task automatic command(input logic snapshot, input logic clear_all, input int link);
    while (status.busy) begin
      @(posedge clk);
      #1;
    end
    cmd_valid = 1'b1;
    cmd = '{clear_all: clear_all, snapshot: snapshot, link: llid_t'(link)};
    @(posedge clk);
    #1;
    cmd_valid = 1'b0;
  endtask

  // Snapshot of one link: the SNAP words are taken into the model, which
  // checks that they lie between the events before and after the command.
  task automatic take_snapshot(input int link, input bit check);
    longint issued;
    longint lo;
    longint hi;
    longint value;
    int waited;
    command(1'b1, 1'b0, link);
    issued = cycle;
    waited = 0;
    while (status.busy && waited < 4 * SNAP_MAX) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (waited > SNAP_MAX) begin
      errors++;
      $display("ERROR tb_stats: snapshot of link %0d busy for %0d cycles", link, waited);
    end
    if (status.snap_link != llid_t'(link)) begin
      errors++;
      $display("ERROR tb_stats: STATS_STATUS names link %0d after a snapshot of %0d",
               status.snap_link, link);
    end
    for (int k = 0; k < MIB_N; k++) begin
      if (k == MIB_DS_OCTETS_HI || k == MIB_US_OCTETS_HI) continue;
      value = longint'(snap[k]);
      if (is_octets(k)) value = value | (longint'(snap[k+1]) << 32);
      expect_range(link, k, issued - 1, issued - 2 - SLOW_WAIT, issued + 1, issued + 1, lo, hi);
      if (check && !in_range(value, lo, hi, wrap_of(k))) begin
        errors++;
        $display("ERROR tb_stats: snapshot of link %0d counter %0d is %0d, expected %0d to %0d",
                 link, k, value, lo, hi);
      end
      snap_sum[key(link, k)] = (snap_sum.exists(key(link, k)) ? snap_sum[key(link, k)] : 0) + value;
    end
    snapshots++;
  endtask

  // Snapshots before a clear covered events that it wipes
  task automatic clear_all();
    command(1'b0, 1'b1, 0);
    clear_at.push_back(cycle);
    snap_sum.delete();
    if (!status.busy) begin
      errors++;
      $display("ERROR tb_stats: STATS_STATUS.BUSY low right after CLEAR_ALL");
    end
    clears++;
  endtask

  task automatic wait_clear_done();
    int waited;
    waited = 0;
    while (status.busy) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (waited > LLID_N + 2) begin
      errors++;
      $display("ERROR tb_stats: CLEAR_ALL busy for %0d cycles", waited);
    end
  endtask

  // Every counter of the given links, exact once traffic has stopped: a
  // snapshot of each link, then MIB reads, which must be zero, of a few.
  task automatic final_check(input int first, input int last);
    logic [31:0] value;
    longint asked;
    traffic_on = 1'b0;
    repeat (40) @(posedge clk);
    #1;
    for (int link = first; link <= last; link++) begin
      take_snapshot(link, 1'b1);
      if (link % 37 == 0) begin
        for (int k = 0; k < MIB_WORDS; k++) begin
          mib_read(link, k, value, asked);
          if (value != '0) begin
            errors++;
            $display("ERROR tb_stats: MIB[%0d][%0d] reads %0d after its snapshot", link, k, value);
          end
        end
      end
    end
  endtask

  task automatic reset_unit(input int cycles);
    #1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    while (!sweep_busy) begin
      @(posedge clk);
      #1;
    end
    while (sweep_busy) begin
      @(posedge clk);
      #1;
    end
  endtask

  // TESTS
  task automatic test_rate();
    link_mode = LINKS_ALL;
    fast_pct  = 100;
    slow_pct  = 100;
    traffic_on = 1'b1;
    repeat (3000) begin
      check_read_bounds(int'(rnd() % LLID_N), int'(rnd() % MIB_WORDS));
    end
    final_check(0, LLID_N - 1);
  endtask

  task automatic test_repeat();
    link_mode = LINKS_FEW;
    fast_pct  = 100;
    slow_pct  = 100;
    traffic_on = 1'b1;
    repeat (1500) begin
      check_read_bounds(int'(few[rnd()%2]), int'(rnd() % MIB_N));
    end
    final_check(0, LLID_N - 1);
  endtask

  task automatic test_snapshot();
    logic [31:0] value;
    longint asked;
    link_mode = LINKS_FEW;
    fast_pct  = 100;
    slow_pct  = 100;
    traffic_on = 1'b1;
    repeat (800) begin
      take_snapshot(int'(few[rnd()%2]), 1'b1);
      if (rnd() % 2 == 0) mib_read(int'(few[rnd()%2]), int'(rnd() % MIB_WORDS), value, asked);
    end
    link_mode = LINKS_ALL;
    repeat (400) take_snapshot(int'(rnd() % LLID_N), 1'b1);
    final_check(0, LLID_N - 1);
  endtask

  task automatic test_clear();
    link_mode = LINKS_ALL;
    fast_pct  = 100;
    slow_pct  = 100;
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    #1;
    clear_all();
    repeat (60) @(posedge clk);
    #1;
    take_snapshot(5, 1'b0);
    wait_clear_done();
    repeat (300) @(posedge clk);
    #1;
    link_mode = LINKS_FEW;
    clear_all();
    wait_clear_done();
    repeat (100) begin
      check_read_bounds(int'(few[rnd()%2]), int'(rnd() % MIB_N));
    end
    final_check(0, LLID_N - 1);
  endtask

  task automatic test_reset();
    link_mode = LINKS_ALL;
    fast_pct  = 100;
    slow_pct  = 100;
    traffic_on = 1'b1;
    repeat (500) @(posedge clk);
    #1;
    // Reset with a snapshot in progress and traffic running through the sweep
    command(1'b1, 1'b0, 9);
    reset_unit(1);
    for (int k = 0; k < MIB_WORDS; k++) check_read_bounds(9, k);
    repeat (400) @(posedge clk);
    #1;
    // Reset with CLEAR_ALL in progress
    command(1'b0, 1'b1, 0);
    repeat (30) @(posedge clk);
    #1;
    reset_unit(3);
    repeat (400) begin
      check_read_bounds(int'(rnd() % LLID_N), int'(rnd() % MIB_N));
    end
    final_check(0, LLID_N - 1);
  endtask

  // The sent lane at the frame rules' worst case, with random and then
  // repeated links, under MIB reads and snapshots
  task automatic test_sent_rate();
    logic [31:0] value;
    longint asked;
    fast_pct = 100;
    slow_pct = 100;
    sent_frames = 1'b1;
    traffic_on = 1'b1;
    link_mode = LINKS_ALL;
    repeat (1500) check_read_bounds(int'(rnd() % LLID_N), int'(rnd() % MIB_WORDS));
    link_mode = LINKS_FEW;
    repeat (400) begin
      take_snapshot(int'(few[rnd()%2]), 1'b1);
      mib_read(int'(few[rnd()%2]), int'(rnd() % MIB_WORDS), value, asked);
      check_read_bounds(int'(few[rnd()%2]), int'(rnd() % MIB_N));
    end
    final_check(0, LLID_N - 1);
    $display("tb_stats: sent events in runs of 1, 2, 3 and more cycles: %0d %0d %0d %0d",
             sent_runs[0], sent_runs[1], sent_runs[2], sent_runs[3]);
    if (sent_runs[1] == 0 || sent_runs[2] == 0 || sent_runs[3] != 0) begin
      errors++;
      $display("ERROR tb_stats: the sent lane missed the worst-case pattern");
    end
  endtask

  // The 1G lane at 1 in 8 cycles beside every other lane at its bound, its
  // coding drops on the links of the 10G coding lane in the same cycles, under
  // reads, snapshots and a clear, on all links and then on two
  task automatic test_rate_1g();
    logic [31:0] value;
    longint asked;
    if (!US1G_EN) begin
      errors++;
      $display("ERROR tb_stats: test rate_1g needs the 1G path built in");
      return;
    end
    link_mode = LINKS_ALL;
    fast_pct = 100;
    slow_pct = 100;
    share_code_links = 1'b1;
    traffic_on = 1'b1;
    repeat (2000) check_read_bounds(int'(rnd() % LLID_N), int'(rnd() % MIB_WORDS));
    link_mode = LINKS_FEW;
    repeat (600) begin
      check_read_bounds(int'(few[rnd()%2]), MIB_US_CODE_DROP);
      check_read_bounds(int'(few[rnd()%2]), int'(MIB_US_CRC8_DROP + rnd() % 10));
      if (rnd() % 3 == 0) take_snapshot(int'(few[rnd()%2]), 1'b1);
      if (rnd() % 4 == 0) mib_read(int'(few[rnd()%2]), int'(rnd() % MIB_WORDS), value, asked);
    end
    clear_all();
    wait_clear_done();
    repeat (300) check_read_bounds(int'(few[rnd()%2]), int'(rnd() % MIB_N));
    final_check(0, LLID_N - 1);
    $display("tb_stats: %0d events on the 1G lane, %0d of them coding drops", lane_1g_events, lane_1g_code);
    if (lane_1g_events < 1000 || lane_1g_code < 300) begin
      errors++;
      $display("ERROR tb_stats: too few 1G lane events");
    end
  endtask

  initial begin
    longint seed;
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "rate";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    errors = 0;
    events = 0;
    reads = 0;
    snapshots = 0;
    clears = 0;
    max_ack = 0;
    cycle = 0;
    traffic_on = 1'b0;
    link_mode = LINKS_ALL;
    fast_pct = 0;
    slow_pct = 0;
    sent_frames = 1'b0;
    sent_block = 1;
    sent_tight = 1'b0;
    sent_runs = '{default: 0};
    sent_run = 0;
    gap_ds_sent = 0;
    gap_us_outcome = 0;
    gap_us_deliver = 0;
    gap_us_1g = 0;
    lane_1g_code = 0;
    lane_1g_events = 0;
    share_code_links = 1'b0;
    for (int lane = 0; lane < SYNC_LANES; lane++) gap_sync[lane] = 0;
    few[0] = llid_t'(rnd());
    few[1] = few[0] + llid_t'(1 + rnd() % 255);
    evt = '0;
    sym_corr = '0;
    code_count = '0;
    code_clears = 0;
    cnt_clear = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    host_valid = 1'b0;
    host = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    reset_unit(1);

    case (name)
      "rate":     test_rate();
      "repeat":   test_repeat();
      "snapshot": test_snapshot();
      "clear":    test_clear();
      "reset":    test_reset();
      "sent_rate": test_sent_rate();
      "rate_1g": test_rate_1g();
      default: begin
        errors++;
        $display("ERROR tb_stats: no test %s", name);
      end
    endcase

    $display("tb_stats: %s, %0d events, %0d MIB reads (answer within %0d cycles), %0d snapshots, %0d clears, %0d errors",
             name, events, reads, max_ack, snapshots, clears, errors);
    if (events == 0 || reads == 0 || snapshots == 0) begin
      errors++;
      $display("ERROR tb_stats: the test did not exercise the unit");
    end
    if (US1G_EN && lane_1g_code == 0) begin
      errors++;
      $display("ERROR tb_stats: no coding drop on the 1G lane");
    end
    if (US1G_EN) $display("tb_stats: %0d coding drop events on the 1G lane", lane_1g_code);
    if (code_clears == 0) begin
      errors++;
      $display("ERROR tb_stats: no port counter clear met coding drops");
    end
    if (max_ack > ACK_MAX) begin
      errors++;
      $display("ERROR tb_stats: a MIB read took %0d cycles", max_ack);
    end
    if (errors == 0) $display("tb_stats: PASS");
    else $error("tb_stats: FAIL");
    $finish;
  end

endmodule
