// Smoke test of bat_grant against a 64-bit time model.
module tb_grant;
  import bat_pkg::*;

  localparam int MAX_PLACED = 1 << 16;
  localparam int GROUP_WAIT = 8;
  localparam int LIST_DEPTH = WIN_LIST_DEPTH;
  localparam longint DRAIN_TQ = 200;
  localparam longint DISC_SPAN_TQ = 12512;
  localparam int HOST_ACK_MAX = 6;

  typedef enum int {
    SRC_DISC,
    SRC_DBA,
    SRC_HOST
  } src_e;

  typedef struct {
    src_e       src;
    grant_req_t req;
    longint     now64;
    int         rtt;
    longint     cycle;
    bit         strict;  // GATE FIFO drained freely, so the group wait is exact
    bit         clean;   // no other source was offered since the previous request
  } accepted_t;

  // CLOCK, RESET, TIME
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic sweep_busy;
  llid_t sweep_addr;
  cfg_t cfg;
  time_t now;
  longint now64;
  longint cycle;
  longint jump_tq;
  int errors;
  int gates_by_count[GATE_GRANTS_MAX+1];
  int windows_checked;
  int windows_cancelled;
  int host_reads;

  // PRNG
  logic [63:0] rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + rnd() % (hi - lo + 1);
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR tb_grant: %s (cycle %0d)", msg, cycle);
  endtask

  // DUT
  logic disc_valid, disc_ready, dba_valid, dba_ready, host_valid, host_ready;
  grant_req_t disc_req, dba_req, host_req;
  logic place_valid;
  grant_place_t place;
  tq_t horizon;
  logic rtt_wr_valid;
  rtt_wr_t rtt_wr;
  logic gate_valid, gate_ready, gate_done_valid;
  gate_desc_t gate;
  gate_done_t gate_done;
  logic win_valid, win_pop;
  win_t win;
  logic hwin_valid, hwin_ack;
  host_req_t hwin;
  logic [31:0] hwin_rdata;
  evt_vec_t evt;

  bat_grant u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_sweep_addr     (sweep_addr),
      .i_disc_valid     (disc_valid),
      .i_disc_req       (disc_req),
      .o_disc_ready     (disc_ready),
      .i_dba_valid      (dba_valid),
      .i_dba_req        (dba_req),
      .o_dba_ready      (dba_ready),
      .i_host_valid     (host_valid),
      .i_host_req       (host_req),
      .o_host_ready     (host_ready),
      .o_place_valid    (place_valid),
      .o_place          (place),
      .o_horizon        (horizon),
      .i_rtt_wr_valid   (rtt_wr_valid),
      .i_rtt_wr         (rtt_wr),
      .o_gate_valid     (gate_valid),
      .o_gate           (gate),
      .i_gate_ready     (gate_ready),
      .i_gate_done_valid(gate_done_valid),
      .i_gate_done      (gate_done),
      .o_win_valid      (win_valid),
      .o_win            (win),
      .i_win_pop        (win_pop),
      .i_hwin_valid     (hwin_valid),
      .i_hwin           (hwin),
      .o_hwin_ack       (hwin_ack),
      .o_hwin_rdata     (hwin_rdata),
      .o_evt            (evt)
  );

  // MODEL STATE
  accepted_t acc[MAX_PLACED];
  int acc_n;
  int rtt_table[LLID_N];
  longint next_free64;
  int pop_k;
  int gate_k;  // first placement of the next GATE
  int gate_serial;
  int gate_of[MAX_PLACED];
  longint gate_start[MAX_PLACED];
  bit gate_taken[MAX_PLACED];
  bit gate_cancel[MAX_PLACED];
  bit done_sent[MAX_PLACED];
  int place_k;
  longint place_start[MAX_PLACED];
  longint place_stop[MAX_PLACED];
  bit place_seen[MAX_PLACED];

  // STIMULUS CONTROLS
  int traffic_pct;  // chance per cycle of new requests
  int gate_ready_pct;
  int pop_pct;
  int cancel_pct;
  int rtt_wr_pct;
  int hwin_pct;
  bit pop_hold;
  bit disc_on;

  grant_req_t disc_q[$];
  grant_req_t dba_q[$];
  grant_req_t host_q[$];

  // Pending GATE outcomes, sent a few cycles after each GATE is taken
  typedef struct {
    longint     due;
    gate_done_t done;
    int         first_k;
  } done_pend_t;
  done_pend_t done_q[$];
  int done_first_k;

  function automatic longint near64(input tq_t value, input longint ref64);
    longint diff;
    diff = longint'($signed(value - ref64[31:0]));
    return ref64 + diff;
  endfunction

  // TIME AND SWEEP
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      now        <= '0;
      now64      <= 0;
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
    end else begin
      if (jump_tq != 0) begin
        now.tq <= now.tq + tq_t'(jump_tq);
        now64  <= now64 + jump_tq;
      end else if (now.fifth >= 3'd1) begin
        now.fifth <= now.fifth - 3'd1;
        now.tq    <= now.tq + 1;
        now64     <= now64 + 1;
      end else begin
        now.fifth <= 3'd4;
      end
      if (sweep_busy) begin
        sweep_addr <= sweep_addr + 1'b1;
        if (sweep_addr == 8'hFF) sweep_busy <= 1'b0;
      end
    end
  end

  // REQUEST SOURCES
  task automatic make_group(input src_e src);
    int size;
    llid_t llid;
    grant_req_t r;
    size = int'(rnd_range(1, 6));
    llid = llid_t'(rnd_range(0, 7));
    for (int i = 0; i < size; i++) begin
      r.disc = 1'b0;
      r.llid = llid;
      r.len  = 16'(rnd_range(90, 400));
      // Some groups end without last, so the next request or the wait closes them
      r.last = (i == size - 1) && (rnd() % 4 != 0);
      if (src == SRC_DBA) dba_q.push_back(r);
      else host_q.push_back(r);
    end
  endtask

  always @(posedge clk) begin
    grant_req_t r;
    if (!rst_n) begin
      disc_q.delete();
      dba_q.delete();
      host_q.delete();
    end else if (!sweep_busy && rnd() % 100 < traffic_pct) begin
      case (rnd() % 4)
        0: begin
          if (disc_on && disc_q.size() < 4) begin
            r.disc = rnd() % 2 == 0;
            r.llid = llid_t'(rnd_range(0, 7));
            r.len  = r.disc ? cfg.disc_len : cfg.ack_len;
            r.last = 1'b1;
            disc_q.push_back(r);
          end
        end
        1: if (dba_q.size() < 8) make_group(SRC_DBA);
        default: if (host_q.size() < 8) make_group(SRC_HOST);
      endcase
    end
  end

  // Present the queue fronts; a taken request is replaced in the same edge
  always @(posedge clk) begin
    if (!rst_n) begin
      disc_valid <= 1'b0;
      dba_valid  <= 1'b0;
      host_valid <= 1'b0;
    end else begin
      if (disc_valid && disc_ready) void'(disc_q.pop_front());
      if (dba_valid && dba_ready) void'(dba_q.pop_front());
      if (host_valid && host_ready) void'(host_q.pop_front());
      disc_valid <= disc_q.size() != 0;
      dba_valid  <= dba_q.size() != 0;
      host_valid <= host_q.size() != 0;
      if (disc_q.size() != 0) disc_req <= disc_q[0];
      if (dba_q.size() != 0) dba_req <= dba_q[0];
      if (host_q.size() != 0) host_req <= host_q[0];
    end
  end

  // ACCEPTANCE RECORD
  // A request of another source offered in the gap may close the open group
  // even when a higher source then wins, so such gaps are not checked.
  bit [2:0] gap_sources;

  always @(posedge clk) begin
    int taken;
    accepted_t a;
    if (!rst_n) begin
      gap_sources = '0;
    end else begin
      taken = int'(disc_ready) + int'(dba_ready) + int'(host_ready);
      if (taken > 1) fail("more than one request taken in a cycle");
      if (disc_ready && !disc_valid || dba_ready && !dba_valid || host_ready && !host_valid)
        fail("ready without valid");
      if (taken == 1) begin
        if (disc_ready) begin
          a.src = SRC_DISC;
          a.req = disc_req;
        end else if (dba_ready) begin
          a.src = SRC_DBA;
          a.req = dba_req;
          if (disc_valid) fail("allocator taken over discovery");
        end else begin
          a.src = SRC_HOST;
          a.req = host_req;
          if (disc_valid || dba_valid) fail("host taken over a higher source");
        end
        a.now64 = now64;
        a.rtt = a.req.disc ? 0 : rtt_table[a.req.llid];
        a.cycle = cycle;
        a.strict = gate_ready_pct >= 50;
        a.clean = (gap_sources & ~(3'b001 << a.src)) == '0;
        gap_sources = '0;
        if (rtt_wr_valid && !a.req.disc) fail("placement read taken with an RTT write");
        acc[acc_n] = a;
        acc_n++;
      end else if (disc_valid) begin
        gap_sources[SRC_DISC] = 1'b1;
      end else if (dba_valid) begin
        gap_sources[SRC_DBA] = 1'b1;
      end else if (host_valid) begin
        gap_sources[SRC_HOST] = 1'b1;
      end
    end
  end

  // RTT WRITES AND HOST READS
  // A write to the LLID under a pending read may land before the read, so
  // every value the entry held while the read was pending is accepted.
  int hwin_wait;
  int hwin_ok[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rtt_wr_valid <= 1'b0;
      hwin_valid   <= 1'b0;
      hwin_wait    <= 0;
      hwin_ok.delete();
    end else begin
      if (rtt_wr_valid) begin
        rtt_table[rtt_wr.llid] = int'(rtt_wr.rtt);
        if (hwin_valid && rtt_wr.llid == hwin.llid && hwin.sel == 2'd0)
          hwin_ok.push_back(int'(rtt_wr.rtt));
      end
      rtt_wr_valid <= !sweep_busy && rnd() % 100 < rtt_wr_pct;
      rtt_wr.llid  <= llid_t'(rnd_range(0, 7));
      rtt_wr.rtt   <= 16'(rnd_range(0, 12500));

      if (!hwin_valid && hwin_ack) fail("host window answer with no request");
      if (hwin_valid) begin
        hwin_wait <= hwin_wait + 1;
        if (hwin_ack) begin
          host_reads++;
          if (!(int'(hwin_rdata) inside {hwin_ok}))
            fail($sformatf(
                 "RTT read of LLID %0d gave %0d, expected %0d", hwin.llid, hwin_rdata, hwin_ok[0]));
          hwin_valid <= 1'b0;
        end else if (hwin_wait >= HOST_ACK_MAX - 1) begin
          fail("host window not answered within six cycles");
          hwin_valid <= 1'b0;
        end
      end else if (!sweep_busy && rnd() % 100 < hwin_pct) begin
        hwin_valid <= 1'b1;
        hwin.write <= 1'b0;
        hwin.sel   <= (rnd() % 8 == 0) ? 2'(rnd_range(1, 3)) : 2'd0;
        hwin.llid  <= llid_t'(rnd_range(0, 7));
        hwin.wdata <= '0;
        hwin_wait  <= 0;
        hwin_ok.delete();
      end
    end
  end

  // The table value when the request reaches the port
  always @(posedge clk) begin
    if (rst_n && hwin_valid && hwin_wait == 0) begin
      hwin_ok.push_back((hwin.sel == 2'd0) ? rtt_table[hwin.llid] : 0);
    end
  end

  // GATE CONSUMER
  always @(posedge clk) begin
    gate_done_t d;
    done_pend_t p;
    if (!rst_n) begin
      gate_ready      <= 1'b0;
      gate_done_valid <= 1'b0;
      done_q.delete();
    end else begin
      gate_done_valid <= 1'b0;
      // Marks land at this edge, so windows may be popped from the next one
      if (gate_done_valid) begin
        for (int i = 0; i < int'(gate_done.count); i++) done_sent[done_first_k+i] = 1'b1;
      end
      if (gate_valid && gate_ready) begin
        check_gate();
        d.win_idx = gate.win_idx;
        d.count = gate.count;
        d.cancelled = rnd() % 100 < cancel_pct;
        p.due = cycle + rnd_range(1, 3);
        p.done = d;
        p.first_k = gate_k;
        for (int i = 0; i < int'(gate.count); i++) gate_cancel[gate_k+i] = d.cancelled;
        done_q.push_back(p);
        gate_k = gate_k + int'(gate.count);
      end
      if (done_q.size() != 0 && done_q[0].due <= cycle) begin
        p = done_q.pop_front();
        gate_done_valid <= 1'b1;
        gate_done       <= p.done;
        done_first_k    <= p.first_k;
      end
      gate_ready <= rnd() % 100 < gate_ready_pct;
    end
  end

  task automatic check_gate();
    int count;
    accepted_t a;
    count = int'(gate.count);
    if (count < 1 || count > GATE_GRANTS_MAX) begin
      fail($sformatf("GATE with %0d grants", count));
      return;
    end
    if (gate_k + count > acc_n) begin
      fail("GATE for requests that were never taken");
      return;
    end
    if (int'(gate.win_idx) != gate_k % LIST_DEPTH)
      fail($sformatf("GATE list index %0d, expected %0d", gate.win_idx, gate_k % LIST_DEPTH));
    for (int i = 0; i < count; i++) begin
      a = acc[gate_k+i];
      if (gate.llid != a.req.llid || gate.disc != a.req.disc)
        fail("GATE LLID or discovery flag differs from its requests");
      if (gate.grants[i].len != a.req.len) fail("GATE grant length differs from its request");
      if (a.req.disc && count != 1) fail("discovery grant shares a GATE");
      if (i < count - 1 && a.req.last) fail("request with last set did not close its GATE");
      gate_start[gate_k+i] = longint'(gate.grants[i].start);
      gate_taken[gate_k+i] = 1'b1;
      gate_of[gate_k+i] = gate_serial;
    end
    gates_by_count[count]++;
    gate_serial++;
  endtask

  always @(posedge clk) begin
    if (rst_n && evt != '0) fail("grant unit drove an event");
  end

  // PLACEMENT REPORTS
  always @(posedge clk) begin
    if (rst_n && place_valid) begin
      while (place_k < acc_n && acc[place_k].src != SRC_DISC) place_k++;
      if (place_k >= acc_n) begin
        fail("placement report with no discovery request");
      end else begin
        if (place.llid != acc[place_k].req.llid || place.disc != acc[place_k].req.disc)
          fail("placement report for another request");
        place_start[place_k] = longint'(place.start);
        place_stop[place_k]  = longint'(place.stop);
        place_seen[place_k]  = 1'b1;
        place_k++;
      end
    end
  end

  // LIST CONSUMER AND PLACEMENT CHECK
  always @(posedge clk) begin
    bit do_pop;
    if (!rst_n) begin
      win_pop <= 1'b0;
    end else begin
      do_pop = win_valid && !win_pop && !pop_hold && pop_k < acc_n && done_sent[pop_k]
          && rnd() % 100 < pop_pct;
      if (win_valid && win_pop) begin
        check_window(pop_k);
        pop_k++;
      end
      win_pop <= do_pop;
    end
  end

  task automatic check_window(input int k);
    accepted_t a;
    longint a64;
    longint earliest;
    longint span;
    tq_t exp_bd;
    tq_t exp_stop;
    if (k >= acc_n) begin
      fail("window popped with no request");
      return;
    end
    a = acc[k];
    a64 = near64(win.start, a.now64);
    earliest = a.now64 + longint'(cfg.gate_lead) + longint'(a.rtt) + DRAIN_TQ;
    span = longint'(a.req.len) + (a.req.disc ? DISC_SPAN_TQ : 0);
    if (a64 < next_free64) fail($sformatf("window %0d overlaps the previous one", k));
    if (a64 < earliest) fail($sformatf("window %0d starts before now + lead + RTT + 200", k));
    if (a64 != next_free64 && a64 > earliest + 2)
      fail(
          $sformatf(
          "window %0d at %0d, neither next_free %0d nor earliest %0d", k, a64, next_free64, earliest
          ));
    exp_bd   = win.start + tq_t'(cfg.laser_on) + tq_t'(cfg.sync_time);
    exp_stop = win.start + tq_t'(span);
    if (win.bd != exp_bd || win.stop != exp_stop) fail("window BD or stop time wrong");
    if (win.llid != a.req.llid || win.disc != a.req.disc) fail("window LLID or flag wrong");
    windows_checked++;
    if (win.cancelled) windows_cancelled++;
    if (win.cancelled != gate_cancel[k])
      fail($sformatf("window %0d cancelled mark %0b, expected %0b", k, win.cancelled, gate_cancel[k]
           ));
    if (!gate_taken[k]) fail("window popped before its GATE was taken");
    else if (tq_t'(gate_start[k]) != (a.req.disc ? win.start : win.start - tq_t'(a.rtt)))
      fail($sformatf("window %0d GATE start wrong", k));
    if (a.src == SRC_DISC) begin
      if (!place_seen[k]) fail("discovery request with no placement report");
      else if (tq_t'(place_start[k]) != win.start || tq_t'(place_stop[k]) != win.stop)
        fail("placement report differs from the window");
    end
    next_free64 = a64 + span + longint'(cfg.laser_off) + longint'(cfg.guard);
  endtask

  // GROUPING CHECK over consecutive requests
  task automatic check_grouping(input int upto);
    int run;
    bit fits;
    longint gap;
    run = 1;
    for (int k = 0; k + 1 < upto; k++) begin
      if (!gate_taken[k] || !gate_taken[k+1]) break;
      fits = !acc[k].req.disc && !acc[k+1].req.disc && acc[k].req.llid == acc[k+1].req.llid
          && !acc[k].req.last && run < GATE_GRANTS_MAX;
      gap = acc[k+1].cycle - acc[k].cycle;
      if (fits && gap <= GROUP_WAIT && acc[k+1].clean && gate_of[k] != gate_of[k+1])
        fail($sformatf(
             "requests %0d and %0d should share a GATE (gap %0d, run %0d, src %0d %0d)",
             k,
             k + 1,
             gap,
             run,
             acc[k].src,
             acc[k+1].src
             ));
      if ((!fits || (gap > GROUP_WAIT && acc[k+1].strict)) && gate_of[k] == gate_of[k+1])
        fail($sformatf("requests %0d and %0d should not share a GATE", k, k + 1));
      run = (gate_of[k] == gate_of[k+1]) ? run + 1 : 1;
    end
  endtask

  // PHASES
  task automatic clear_model();
    acc_n = 0;
    pop_k = 0;
    gate_k = 0;
    place_k = 0;
    gate_serial = 0;
    next_free64 = 0;
    for (int i = 0; i < LLID_N; i++) rtt_table[i] = 0;
    for (int i = 0; i < MAX_PLACED; i++) begin
      gate_taken[i]  = 1'b0;
      gate_cancel[i] = 1'b0;
      done_sent[i]   = 1'b0;
      place_seen[i]  = 1'b0;
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    check_grouping(pop_k);
    clear_model();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_sweep();
    while (sweep_busy) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic drain(input int cycles);
    int old;
    old = traffic_pct;
    traffic_pct = 0;
    repeat (cycles) @(posedge clk);
    traffic_pct = old;
  endtask

  task automatic check_outputs_idle();
    if (gate_valid || win_valid || place_valid || hwin_ack)
      fail("outputs not idle during reset and sweep");
    if (disc_ready || dba_ready || host_ready) fail("request taken during reset or sweep");
  endtask

  initial begin
    longint seed;
    int taken_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    errors = 0;
    cycle = 0;
    jump_tq = 0;
    cfg = '0;
    cfg.laser_on = 16'd32;
    cfg.laser_off = 16'd32;
    cfg.sync_time = 16'd50;
    cfg.guard = 16'd4;
    cfg.win_tol = 8'd2;
    cfg.gate_lead = 16'd625;
    cfg.disc_len = 16'd200;
    cfg.ack_len = 16'd100;
    traffic_pct = 0;
    gate_ready_pct = 80;
    pop_pct = 50;
    cancel_pct = 20;
    rtt_wr_pct = 5;
    hwin_pct = 3;
    pop_hold = 1'b0;
    disc_on = 1'b1;
    clear_model();
    for (int i = 0; i < LLID_N; i++) rtt_table[i] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Outputs stay quiet through the sweep
    repeat (20) begin
      @(posedge clk);
      check_outputs_idle();
    end
    wait_sweep();

    // Mixed traffic with backpressure and cancels
    $display("tb_grant: mixed traffic");
    traffic_pct = 30;
    repeat (15000) @(posedge clk);
    drain(3000);
    check_grouping(pop_k);
    if (pop_k != acc_n) fail($sformatf("%0d windows taken, %0d popped", acc_n, pop_k));

    // Slow GATE consumer fills the GATE FIFO
    $display("tb_grant: GATE FIFO backpressure");
    gate_ready_pct = 3;
    repeat (4000) @(posedge clk);
    gate_ready_pct = 80;
    drain(3000);
    if (pop_k != acc_n) fail("windows left after GATE backpressure");

    // The list fills and stops taking requests until a pop
    $display("tb_grant: full list");
    pop_hold = 1'b1;
    disc_on = 1'b0;
    traffic_pct = 60;
    taken_before = acc_n;
    repeat (3000) @(posedge clk);
    traffic_pct = 0;
    repeat (200) @(posedge clk);
    if (acc_n - taken_before != LIST_DEPTH)
      fail($sformatf("list took %0d windows, expected %0d", acc_n - taken_before, LIST_DEPTH));
    if (!win_valid) fail("full list shows no head");
    host_q.push_back('{disc: 1'b0, llid: 8'd3, len: 16'd100, last: 1'b1});
    repeat (50) @(posedge clk);
    if (acc_n - taken_before != LIST_DEPTH) fail("request taken by a full list");
    pop_hold = 1'b0;
    disc_on  = 1'b1;
    drain(6000);
    if (pop_k != acc_n) fail("windows left after the full list");

    // Reset in mid-traffic, outputs quiet and RTT table cleared by the sweep
    $display("tb_grant: reset under traffic");
    traffic_pct = 40;
    repeat (700) @(posedge clk);
    do_reset(3);
    repeat (100) begin
      @(posedge clk);
      check_outputs_idle();
    end
    wait_sweep();
    repeat (300) @(posedge clk);
    drain(3000);
    if (pop_k != acc_n) fail("windows left after the reset");

    // Idle 40 s after reset, then a discovery window: next_free must not look
    // like the future once now has moved 2.5e9 TQ past it
    $display("tb_grant: discovery after 40 s idle");
    traffic_pct = 0;
    rtt_wr_pct = 0;
    hwin_pct = 0;
    do_reset(2);
    wait_sweep();
    jump_tq = 1_000_000;
    repeat (2500) @(posedge clk);
    jump_tq = 0;
    repeat (3) @(posedge clk);
    if (horizon != 0) fail($sformatf("horizon %0d after a long idle", horizon));
    taken_before = acc_n;
    disc_q.push_back('{disc: 1'b1, llid: 8'd0, len: cfg.disc_len, last: 1'b1});
    repeat (40) @(posedge clk);
    if (acc_n != taken_before + 1) begin
      fail("discovery request not taken after the idle");
    end else begin
      if (pop_k != acc_n) fail("discovery window not popped");
      if (!place_seen[taken_before] || longint'(tq_t'(place_start[taken_before] - acc[taken_before].now64)) > 1000)
        fail("first window after 40 s not placed near now");
      $display("tb_grant: now %0d, window at %0d", acc[taken_before].now64, near64(
               tq_t'(place_start[taken_before]), acc[taken_before].now64));
    end
    if (horizon == 0 || horizon > 32'd14000)
      fail($sformatf("horizon %0d after one window", horizon));

    // Traffic again after the idle
    traffic_pct = 30;
    rtt_wr_pct = 5;
    hwin_pct = 3;
    repeat (5000) @(posedge clk);
    drain(3000);
    check_grouping(pop_k);
    if (pop_k != acc_n) fail("windows left at the end");

    $display("tb_grant: %0d windows checked, %0d cancelled, %0d host reads", windows_checked,
             windows_cancelled, host_reads);
    $display("tb_grant: GATEs with 1, 2, 3, 4 grants: %0d %0d %0d %0d", gates_by_count[1],
             gates_by_count[2], gates_by_count[3], gates_by_count[4]);
    $display("tb_grant: %0d errors", errors);
    if (errors == 0) $display("tb_grant: PASS");
    else $error("tb_grant: FAIL");
    $finish;
  end

endmodule
