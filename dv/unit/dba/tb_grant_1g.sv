// Unit testbench of bat_grant with windows of both rates against the placement rule.
module tb_grant_1g;
  import bat_pkg::*;

  localparam longint DRAIN_TQ = 200;
  localparam longint DISC_SPAN_TQ = 12512;
  localparam longint WATCHDOG_CYCLES = 200_000;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic rst_n;
  cfg_t cfg;
  time_t now;
  logic sweep_busy;
  llid_t sweep_addr;
  logic [LLID_N-1:0] rate_1g;
  logic disc_valid;
  grant_req_t disc_req;
  logic disc_ready;
  logic dba_valid;
  grant_req_t dba_req;
  logic dba_ready;
  logic place_valid;
  grant_place_t place;
  tq_t horizon;
  logic rtt_wr_valid;
  rtt_wr_t rtt_wr;
  logic gate_valid;
  gate_desc_t gate;
  logic win_valid;
  win_t win;
  logic sched_busy;
  logic hwin_ack;
  logic [31:0] hwin_rdata;
  evt_vec_t evt;
  link_evt_t link_evt;

  bat_grant u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_sweep_addr     (sweep_addr),
      .i_llid_rate_1g   (rate_1g),
      .i_disc_valid     (disc_valid),
      .i_disc_req       (disc_req),
      .o_disc_ready     (disc_ready),
      .i_dba_valid      (dba_valid),
      .i_dba_req        (dba_req),
      .o_dba_ready      (dba_ready),
      .i_host_valid     (1'b0),
      .i_host_req       ('0),
      .o_host_ready     (),
      .o_place_valid    (place_valid),
      .o_place          (place),
      .o_horizon        (horizon),
      .i_rtt_wr_valid   (rtt_wr_valid),
      .i_rtt_wr         (rtt_wr),
      .o_gate_valid     (gate_valid),
      .o_gate           (gate),
      .i_gate_ready     (1'b1),
      .i_gate_done_valid(1'b0),
      .i_gate_done      ('0),
      .o_win_valid      (win_valid),
      .o_win            (win),
      .i_win_pop        (win_valid),
      .i_win_open       (1'b0),
      .i_place_hold     (1'b0),
      .o_sched_busy     (sched_busy),
      .i_hwin_valid     (1'b0),
      .i_hwin           ('0),
      .o_hwin_ack       (hwin_ack),
      .o_hwin_rdata     (hwin_rdata),
      .o_evt            (evt),
      .o_link_evt       (link_evt)
  );

  // RUN STATE
  int errors;
  int checks;
  longint cycle;
  longint rtt[LLID_N];

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // TIME AND SWEEP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now        <= '0;
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
    end else begin
      now.tq <= now.tq + 1'b1;
      if (sweep_busy) begin
        sweep_addr <= sweep_addr + 1'b1;
        if (sweep_addr == 8'hFF) sweep_busy <= 1'b0;
      end
    end
  end

  // RULES OF THE SPECIFICATION
  function automatic longint lead_in_use();
    return longint'(cfg.rx_reset_lead);
  endfunction

  function automatic longint gap_10g();
    longint gap;
    longint overhead;
    gap = longint'(cfg.laser_off) + longint'(cfg.guard);
    if (2 * longint'(cfg.win_tol) > gap) gap = 2 * longint'(cfg.win_tol);
    overhead = longint'(cfg.laser_on) + longint'(cfg.sync_time);
    if (longint'(cfg.win_tol) + 4 - overhead > gap) gap = longint'(cfg.win_tol) + 4 - overhead;
    if (lead_in_use() + longint'(cfg.win_tol) + 7 > gap)
      gap = lead_in_use() + longint'(cfg.win_tol) + 7;
    return gap;
  endfunction

  function automatic longint gap_1g();
    longint gap;
    gap = longint'(cfg.laser_off_1g) + longint'(cfg.guard);
    if (2 * longint'(cfg.win_tol) > gap) gap = 2 * longint'(cfg.win_tol);
    if (lead_in_use() + longint'(cfg.win_tol) + 7 > gap)
      gap = lead_in_use() + longint'(cfg.win_tol) + 7;
    return gap;
  endfunction

  function automatic longint first_arrival(input bit is_1g);
    if (is_1g) return longint'(cfg.laser_on_1g) + longint'(cfg.sync_time_1g);
    return longint'(cfg.laser_on) + longint'(cfg.sync_time);
  endfunction

  // REQUESTS
  typedef struct {
    bit     disc;
    int     llid;
    longint len;
    bit     is_1g;  // rate the window must have
    bit     flip;   // the LLID's rate bit changes in the cycle after the request is taken
  } plan_t;

  typedef struct {
    plan_t  plan;
    longint now_after;  // localTime in the cycle after the request was taken
  } taken_t;

  plan_t plans[$];
  taken_t taken[$];
  win_t windows[$];
  gate_desc_t gates[$];
  always @(posedge clk) begin
    if (rst_n && ((disc_valid && disc_ready) || (dba_valid && dba_ready))) begin
      taken.push_back('{plan: plans[0], now_after: longint'(now.tq) + 1});
      if (plans[0].flip) rate_1g[plans[0].llid] <= !rate_1g[plans[0].llid];
      void'(plans.pop_front());
    end
    if (rst_n && win_valid) windows.push_back(win);
    if (rst_n && gate_valid) gates.push_back(gate);
  end

  // One offer a cycle from the head of the plan, held until taken
  always @* begin
    disc_valid = 1'b0;
    dba_valid  = 1'b0;
    disc_req   = '0;
    dba_req    = '0;
    if (rst_n && !sweep_busy && plans.size() != 0) begin
      if (plans[0].disc) begin
        disc_valid       = 1'b1;
        disc_req.disc    = 1'b1;
        disc_req.len     = 16'(plans[0].len);
        disc_req.last    = 1'b1;
        disc_req.rate_1g = plans[0].is_1g;
      end else begin
        dba_valid    = 1'b1;
        dba_req.llid = llid_t'(plans[0].llid);
        dba_req.len  = 16'(plans[0].len);
        dba_req.last = 1'b1;
        // A unicast request's own rate field must not matter
        dba_req.rate_1g = !plans[0].is_1g;
      end
    end
  end

  // CHECK
  // Each window starts at the latest of the previous end plus the previous
  // window's own gap and the two earliest-arrival terms.
  task automatic check_windows();
    longint next_free;
    next_free = 0;
    checks++;
    if (windows.size() != taken.size() || gates.size() != taken.size()) begin
      fail($sformatf(
           "%0d requests taken, %0d windows and %0d GATEs",
           taken.size(),
           windows.size(),
           gates.size()
           ));
      return;
    end
    foreach (taken[i]) begin
      plan_t  p;
      longint start;
      longint rtt_used;
      longint stop;
      p = taken[i].plan;
      rtt_used = p.disc ? 0 : rtt[p.llid];
      start = taken[i].now_after + longint'(cfg.gate_lead) + rtt_used + DRAIN_TQ;
      if (taken[i].now_after + lead_in_use() + 6 > start)
        start = taken[i].now_after + lead_in_use() + 6;
      if (next_free > start) start = next_free;
      stop = start + p.len + (p.disc ? DISC_SPAN_TQ : 0);
      next_free = stop + (p.is_1g ? gap_1g() : gap_10g());
      checks++;
      if (windows[i].start != tq_t'(start) || windows[i].stop != tq_t'(stop)
          || windows[i].bd != tq_t'(start + first_arrival(
              p.is_1g
          )) || windows[i].rate_1g != p.is_1g || windows[i].disc != p.disc ||
              (!p.disc && windows[i].llid != llid_t'(p.llid)) || windows[i].cancelled)
        fail($sformatf(
             "window %0d (%s %s): start %0d stop %0d bd %0d rate %0d, wanted %0d %0d %0d rate %0d",
             i,
             p.disc ? "discovery" : "unicast",
             p.is_1g ? "1G" : "10G",
             windows[i].start,
             windows[i].stop,
             windows[i].bd,
             windows[i].rate_1g,
             start,
             stop,
             start + first_arrival(
                 p.is_1g
             ),
             p.is_1g
             ));
      checks++;
      if (gates[i].count != 3'd1 || gates[i].disc != p.disc
          || gates[i].rate_1g != (p.disc && p.is_1g)
          || gates[i].grants[0].start != tq_t'(start - rtt_used)
          || gates[i].grants[0].len != 16'(p.len))
        fail($sformatf(
             "GATE %0d: disc %0d rate %0d start %0d len %0d, wanted rate %0d start %0d",
             i,
             gates[i].disc,
             gates[i].rate_1g,
             gates[i].grants[0].start,
             gates[i].grants[0].len,
             p.disc && p.is_1g,
             start - rtt_used
             ));
    end
  endtask

  // MAIN
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("tb_grant_1g: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic run(input cfg_t run_cfg);
    cfg   = run_cfg;
    rst_n = 1'b0;
    plans.delete();
    taken.delete();
    windows.delete();
    gates.delete();
    rate_1g = '0;
    rate_1g[2] = 1'b1;
    rate_1g[3] = 1'b1;
    rate_1g[5] = 1'b1;
    rtt_wr_valid = 1'b0;
    rtt_wr = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (!sweep_busy);
    for (int llid = 1; llid <= 5; llid++) begin
      rtt[llid] = 10 * llid + 3;
      @(negedge clk);
      rtt_wr_valid = 1'b1;
      rtt_wr.llid  = llid_t'(llid);
      rtt_wr.rtt   = 16'(rtt[llid]);
    end
    @(negedge clk);
    rtt_wr_valid = 1'b0;
    repeat (4) @(negedge clk);
    // Both orders of the two rates, discovery windows of each, and a rate
    // bit that changes right after its request is taken
    plans = '{
        '{1'b0, 1, 100, 1'b0, 1'b0},
        '{1'b0, 2, 200, 1'b1, 1'b0},
        '{1'b0, 3, 150, 1'b1, 1'b0},
        '{1'b1, 0, 300, 1'b1, 1'b0},
        '{1'b1, 0, 200, 1'b0, 1'b0},
        '{1'b0, 1, 50, 1'b0, 1'b0},
        '{1'b0, 5, 120, 1'b1, 1'b1},
        '{1'b0, 4, 80, 1'b0, 1'b1},
        '{1'b0, 5, 60, 1'b0, 1'b0},
        '{1'b0, 4, 70, 1'b1, 1'b0}
    };
    wait (plans.size() == 0);
    // Every window passes the list head, three cycles each
    repeat (200) @(posedge clk);
    check_windows();
  endtask

  initial begin
    cfg_t c;
    int   seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    checks = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    $display("test place, seed %0d", seed);

    // G1 above G by the 1G laser-off time
    c = '0;
    c.laser_on = 16'd32;
    c.laser_off = 16'd32;
    c.sync_time = 16'd50;
    c.guard = 16'd4;
    c.win_tol = 8'd2;
    c.gate_lead = 16'd625;
    c.rx_reset_lead = 16'd16;
    c.laser_on_1g = 16'd40;
    c.sync_time_1g = 16'd54 + 16'(seed);
    c.laser_off_1g = 16'd100;
    run(c);

    // G1 below G, with the reset term taking over the 1G gap
    c.laser_off = 16'd90;
    c.laser_off_1g = 16'd8;
    c.win_tol = 8'd12;
    c.rx_reset_lead = 16'd40;
    run(c);

    if (checks < 20) fail("too few checks ran");
    $display("RESULT: %0d placement checks, %0d errors", checks, errors);
    if (errors != 0) $error("test place: %0d failure(s)", errors);
    $finish;
  end

endmodule
