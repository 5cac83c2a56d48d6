// Unit bench of bat_disc with simple models of the grant placer and the MAC.
module tb_disc;
  import bat_pkg::*;

  localparam int HOST_WAIT_MAX = 6;
  localparam longint TIMEOUT_TQ = 40_000;
  localparam longint UNIT_TQ = 4096;
  localparam longint PASS_CYCLES = 1030;  // one sweeper pass and the pipeline

  // CLOCK, RESET, TIME
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic sweep_busy;
  llid_t sweep_addr;
  int sweep_count;
  cfg_t cfg;
  time_t now;
  longint now64;  // TQ without wrap
  int jump_tq;  // extra TQ per cycle to reach timeouts sooner
  longint cycle;
  int errors;
  string test_name;

  logic [63:0] rng_state;

  // Latest deregistration past its rule: the unit's rounding plus one sweeper
  // pass, which is longer in TQ while the test speeds time up.
  function automatic longint timeout_slack();
    return 3 * UNIT_TQ + PASS_CYCLES * (jump_tq + 1);
  endfunction

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR tb_disc: %s (cycle %0d, TQ %0d)", msg, cycle, now64);
  endtask

  // DUT
  logic msg_valid, msg_ready;
  mpcp_msg_t msg;
  logic req_valid, req_ready;
  grant_req_t req;
  logic place_valid;
  grant_place_t place;
  tq_t horizon;
  logic rtt_wr_valid;
  rtt_wr_t rtt_wr;
  logic reg_valid, reg_ready;
  reg_desc_t reg_desc;
  logic reg_sent_valid;
  reg_desc_t reg_sent;
  logic [LLID_N-1:0] llid_registered, llid_active;
  logic [LLID_N-1:0] llid_rate_1g, llid_fec;
  llid_t last_reg, last_dereg;
  logic disc_hold;
  logic hdereg_valid, hdereg_ready;
  llid_t hdereg_llid;
  logic host_valid, host_ack;
  host_req_t host;
  logic [31:0] host_rdata;
  evt_vec_t evt;

  bat_disc u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_sweep_addr     (sweep_addr),
      .i_msg_valid      (msg_valid),
      .i_msg            (msg),
      .o_msg_ready      (msg_ready),
      .o_req_valid      (req_valid),
      .o_req            (req),
      .i_req_ready      (req_ready),
      .i_place_valid    (place_valid),
      .i_place          (place),
      .i_horizon        (horizon),
      .o_rtt_wr_valid   (rtt_wr_valid),
      .o_rtt_wr         (rtt_wr),
      .o_reg_valid      (reg_valid),
      .o_reg            (reg_desc),
      .i_reg_ready      (reg_ready),
      .i_reg_sent_valid (reg_sent_valid),
      .i_reg_sent       (reg_sent),
      .o_llid_registered(llid_registered),
      .o_llid_active    (llid_active),
      .o_llid_rate_1g   (llid_rate_1g),
      .o_llid_fec       (llid_fec),
      .o_last_reg       (last_reg),
      .o_last_dereg     (last_dereg),
      .o_disc_hold      (disc_hold),
      .i_hdereg_valid   (hdereg_valid),
      .i_hdereg_llid    (hdereg_llid),
      .o_hdereg_ready   (hdereg_ready),
      .i_host_valid     (host_valid),
      .i_host           (host),
      .o_host_ack       (host_ack),
      .o_host_rdata     (host_rdata),
      .o_evt            (evt)
  );

  // OWNERSHIP SCOREBOARD
  int owner_errors;
  int owed;
  int handouts;
  int releases;

  tb_disc_owner u_owner (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_sweep_busy (sweep_busy),
      .i_now64      (now64),
      .i_jump_tq    (jump_tq),
      .i_onu_timeout(cfg.onu_timeout),
      .i_horizon    (horizon),
      .i_llid_active(llid_active),
      .i_reg_valid  (reg_valid),
      .i_reg_ready  (reg_ready),
      .i_reg        (reg_desc),
      .i_host_valid (host_valid),
      .i_host       (host),
      .i_host_ack   (host_ack),
      .i_host_rdata (host_rdata),
      .o_errors     (owner_errors),
      .o_owed       (owed),
      .o_handouts   (handouts),
      .o_releases   (releases)
  );

  // TIME BASE AND SWEEP
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      now         <= '0;
      now64       <= 0;
      sweep_busy  <= 1'b1;
      sweep_addr  <= '0;
      sweep_count <= 0;
    end else begin
      now   <= time_add(now, tq_t'(jump_tq), 3'd4);
      now64 <= now64 + jump_tq + ((now.fifth == 3'd0) ? 0 : 1);
      if (sweep_busy) begin
        sweep_addr  <= sweep_addr + 1'b1;
        sweep_count <= sweep_count + 1;
        if (sweep_count == LLID_N - 1) sweep_busy <= 1'b0;
      end
    end
  end

  // GRANT PLACER MODEL
  grant_req_t req_seen[$];
  int place_ahead;  // TQ from now to a placed window's end
  int place_delay;
  logic place_due;
  grant_req_t place_req;
  longint place_stop64[LLID_N];
  logic place_align;  // end windows place_align_tq short of a last-seen unit boundary
  longint place_align_tq;
  longint ack_time64[LLID_N];
  logic req_block;  // take no grant request

  always @(posedge clk) begin
    place_valid <= 1'b0;
    if (!rst_n) begin
      req_ready   <= 1'b0;
      place_due   <= 1'b0;
      place_delay <= 0;
    end else begin
      req_ready <= !req_block && (rnd() % 4) != 0;
      if (req_valid && req_ready) begin
        if (place_due) fail("second request before the first was placed");
        req_seen.push_back(req);
        place_req   <= req;
        place_due   <= 1'b1;
        place_delay <= 2 + rnd() % 5;
      end else if (place_due) begin
        if (place_delay == 0) begin
          place_valid <= 1'b1;
          place.disc  <= place_req.disc;
          place.llid  <= place_req.llid;
          place.start <= now.tq + tq_t'(place_ahead) - tq_t'(place_req.len);
          place.stop  <= now.tq + tq_t'(place_ahead + place_pad(now64 + place_ahead));
          if (!place_req.disc)
            place_stop64[place_req.llid] <= now64 + place_ahead + place_pad(now64 + place_ahead);
          place_due <= 1'b0;
        end else begin
          place_delay <= place_delay - 1;
        end
      end
    end
  end

  function automatic longint place_pad(input longint stop);
    if (!place_align) return 0;
    return (stop / UNIT_TQ + 1) * UNIT_TQ - place_align_tq - stop;
  endfunction

  // MAC MODEL: takes REGISTERs and reports them sent a few cycles later
  reg_desc_t reg_seen[$];
  reg_desc_t sent_q[$];
  int sent_delay[$];
  int reg_ready_pct;

  always @(posedge clk) begin
    reg_sent_valid <= 1'b0;
    if (!rst_n) begin
      reg_ready <= 1'b0;
      sent_q.delete();
      sent_delay.delete();
    end else begin
      reg_ready <= (rnd() % 100) < reg_ready_pct;
      if (reg_valid && reg_ready) begin
        reg_seen.push_back(reg_desc);
        sent_q.push_back(reg_desc);
        sent_delay.push_back(3 + rnd() % 8);
      end
      foreach (sent_delay[i]) sent_delay[i]--;
      if (sent_q.size() > 0 && sent_delay[0] <= 0) begin
        reg_sent_valid <= 1'b1;
        reg_sent       <= sent_q.pop_front();
        void'(sent_delay.pop_front());
      end
    end
  end

  // EVENT COUNTS
  int n_reg_done, n_dereg, n_deny;
  always @(posedge clk) begin
    if (rst_n) begin
      n_reg_done += int'(evt[EV_REG_DONE]);
      n_dereg += int'(evt[EV_DEREG]);
      n_deny += int'(evt[EV_DENY]);
      if ((evt & ~(evt_vec_t'(1) << EV_REG_DONE | evt_vec_t'(1) << EV_DEREG
          | evt_vec_t'(1) << EV_DENY)) != '0)
        fail("event outside the unit's own bits");
    end
  end

  // STIMULUS TASKS
  // The drivers change inputs at the falling edge and look at ready or ack
  // there, so no simulator sees a race with the rising edge.
  task automatic send(input mpcp_kind_e kind, input llid_t llid, input logic disc,
                      input logic [47:0] mac, input logic [7:0] flags, input logic [15:0] port,
                      input logic [15:0] rtt);
    @(negedge clk);
    msg = '0;
    msg.kind = kind;
    msg.llid = llid;
    msg.disc = disc;
    msg.mac = mac;
    msg.flags = flags;
    msg.port = port;
    msg.rtt = rtt;
    msg.pending = 8'(llid);
    msg_valid = 1'b1;
    while (!msg_ready) @(negedge clk);
    @(negedge clk);
    msg_valid = 1'b0;
  endtask

  task automatic host_read(input llid_t llid, input logic [1:0] sel, output logic [31:0] data);
    int waited;
    @(negedge clk);
    host.write = 1'b0;
    host.sel = sel;
    host.llid = llid;
    host.wdata = '0;
    host_valid = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!host_ack && waited < 20);
    if (waited > HOST_WAIT_MAX) fail($sformatf("host read took %0d cycles", waited));
    if ($isunknown(host_rdata)) fail("host read data unknown");
    data = host_rdata;
    host_valid = 1'b0;
  endtask

  task automatic host_dereg(input llid_t llid);
    @(negedge clk);
    hdereg_llid  = llid;
    hdereg_valid = 1'b1;
    while (!hdereg_ready) @(negedge clk);
    @(negedge clk);
    hdereg_valid = 1'b0;
  endtask

  function automatic logic [47:0] onu_mac(input int i);
    return 48'h02_00_5E_00_00_00 + 48'(i * 7 + 1);
  endfunction

  // Wait for the next REGISTER that the MAC model takes
  task automatic expect_reg(input logic [7:0] flags, input llid_t llid, input logic [47:0] mac,
                            input int limit);
    reg_desc_t d;
    int waited = 0;
    while (reg_seen.size() == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (reg_seen.size() == 0) begin
      fail($sformatf("no REGISTER with flags %0h for LLID %0d", flags, llid));
      return;
    end
    d = reg_seen.pop_front();
    if (d.flags != flags || d.mac != mac || (flags != REG_FLAG_DENY && d.llid != llid))
      fail($sformatf(
           "REGISTER flags %0h LLID %0d MAC %h, expected %0h %0d %h",
           d.flags,
           d.llid,
           d.mac,
           flags,
           llid,
           mac
           ));
  endtask

  task automatic expect_no_reg(input int cycles);
    repeat (cycles) @(posedge clk);
    if (reg_seen.size() != 0) fail("unexpected REGISTER");
  endtask

  // Wait for the ACK grant request of an LLID
  task automatic expect_ack_req(input llid_t llid, input int limit);
    grant_req_t r;
    int waited = 0;
    while (req_seen.size() == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (req_seen.size() == 0) begin
      fail($sformatf("no ACK grant request for LLID %0d", llid));
      return;
    end
    r = req_seen.pop_front();
    if (r.disc || r.llid != llid || r.len != cfg.ack_len || !r.last)
      fail($sformatf(
           "grant request disc %0b LLID %0d len %0d, expected ACK grant for %0d",
           r.disc,
           r.llid,
           r.len,
           llid
           ));
  endtask

  task automatic drop_disc_reqs();
    grant_req_t q[$];
    foreach (req_seen[i]) if (!req_seen[i].disc) q.push_back(req_seen[i]);
    req_seen = q;
  endtask

  // Full registration of one ONU; the new LLID is expected to be llid
  task automatic register(input int onu, input llid_t llid);
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(onu), REQ_FLAG_REGISTER, '0, 16'(100 + onu));
    expect_reg(REG_FLAG_REGISTER, llid, onu_mac(onu), 200);
    repeat (15) @(posedge clk);
    drop_disc_reqs();
    expect_ack_req(llid, 200);
    repeat (10) @(posedge clk);
    send(MSG_REG_ACK, llid, 1'b0, onu_mac(onu), ACK_FLAG_ACK, 16'(llid), 16'(100 + onu));
    ack_time64[llid] = now64;
    repeat (6) @(posedge clk);
    if (!llid_registered[llid]) fail($sformatf("LLID %0d not REGISTERED after its ACK", llid));
    if (last_reg != llid) fail("LAST_LLID does not show the new registration");
  endtask

  task automatic wait_inactive(input llid_t llid, input longint limit_tq, output longint at64);
    longint start = now64;
    while (llid_active[llid] && now64 - start < limit_tq) @(posedge clk);
    at64 = now64;
    if (llid_active[llid]) fail($sformatf("LLID %0d still active after %0d TQ", llid, limit_tq));
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    msg_valid <= 1'b0;
    host_valid <= 1'b0;
    hdereg_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reg_seen.delete();
    req_seen.delete();
    @(posedge clk);
    while (sweep_busy) begin
      if (req_valid || reg_valid || llid_active != '0) fail("outputs not idle during the sweep");
      @(posedge clk);
    end
  endtask

  // SMOKE TEST
  task automatic run_smoke();
    logic [31:0] data;
    longint t0, t1, td;
    longint last_sent, last_taken;
    longint last_report[4];
    int free_left;

    // RESET HOLD
    $display("tb_disc: reset hold");
    if (!disc_hold) fail("discovery not held after reset");
    jump_tq = 20;
    t0 = now64;
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(9), REQ_FLAG_REGISTER, '0, 16'd50);
    expect_no_reg(40);
    while (disc_hold && now64 - t0 < 2 * TIMEOUT_TQ) begin
      if (req_valid) fail("discovery requested during the hold");
      @(posedge clk);
    end
    if (now64 - t0 < TIMEOUT_TQ - 400) fail($sformatf("hold ended after %0d TQ", now64 - t0));
    if (disc_hold) fail("hold did not end");
    repeat (20) @(posedge clk);
    if (req_seen.size() == 0 || !req_seen[0].disc || req_seen[0].len != cfg.disc_len)
      fail("no discovery request after the hold");
    jump_tq = 0;
    for (int i = 0; i < LLID_N; i++) begin
      host_read(llid_t'(i), 2'd3, data);
      if (data != 0) fail($sformatf("LLID %0d not FREE after reset", i));
    end

    // REGISTRATION
    $display("tb_disc: registration");
    for (int i = 0; i < 4; i++) register(i, llid_t'(i));
    for (int i = 0; i < 4; i++) begin
      host_read(llid_t'(i), 2'd0, data);
      if (data != onu_mac(i) [31:0]) fail($sformatf("ONU_MAC_LO[%0d] %h", i, data));
      host_read(llid_t'(i), 2'd1, data);
      if (data != {16'h0, onu_mac(i) [47:32]}) fail($sformatf("ONU_MAC_HI[%0d] %h", i, data));
      host_read(llid_t'(i), 2'd3, data);
      if (data != 2) fail($sformatf("LLID_STATE[%0d] %0d", i, data));
    end
    if (n_reg_done != 4) fail($sformatf("REG_DONE counted %0d", n_reg_done));

    // A REPORT and a host read of the same LLID in one cycle
    begin
      logic [31:0] held;
      fork
        send(MSG_REPORT, 8'd1, 1'b0, onu_mac(1), '0, '0, 16'd201);
        host_read(8'd1, 2'd3, held);
      join
    end

    // MPCP TIMEOUT: LLIDs 0 to 2 report, LLID 3 goes quiet
    $display("tb_disc: MPCP timeout");
    jump_tq = 2;
    for (int i = 0; i < 4; i++) last_report[i] = now64;
    t0 = now64;
    while (llid_active[3] && now64 - t0 < TIMEOUT_TQ + 2 * timeout_slack()) begin
      for (int i = 0; i < 3; i++) begin
        send(MSG_REPORT, llid_t'(i), 1'b0, onu_mac(i), '0, '0, 16'(200 + i));
        last_report[i] = now64;
      end
      for (int k = 0; k < 1000 && llid_active[3]; k++) @(posedge clk);
      drop_disc_reqs();
    end
    // Deregistered at the first sweep once localTime[27:12] passes the unit of
    // its last MPCPDU by ONU_TIMEOUT / 4096 + 2.
    td = (ack_time64[3] / UNIT_TQ + TIMEOUT_TQ / UNIT_TQ + 2) * UNIT_TQ;
    if (llid_active[3]) fail("silent LLID not deregistered");
    else if (now64 < td || now64 > td + PASS_CYCLES * (jump_tq + 1) + 20)
      fail($sformatf("silent LLID deregistered at %0d TQ, rule gives %0d", now64, td));
    if (now64 - ack_time64[3] <= TIMEOUT_TQ) fail("silent LLID deregistered before ONU_TIMEOUT");
    for (int i = 0; i < 3; i++)
      if (!llid_registered[i]) fail($sformatf("reporting LLID %0d lost", i));
    expect_reg(REG_FLAG_DEREGISTER, 8'd3, onu_mac(3), 200);
    if (last_dereg != 3) fail("LAST_LLID does not show the deregistration");
    host_read(8'd0, 2'd2, data);
    if (data != 32'(16'((last_report[0] - 100) / UNIT_TQ))
        && data != 32'(16'((last_report[0] + 100) / UNIT_TQ)))
      fail($sformatf("LAST_SEEN[0] %0d, last REPORT at unit %0d", data, last_report[0] / UNIT_TQ));

    // HOST DEREGISTRATION AND QUARANTINE
    $display("tb_disc: host deregistration and quarantine");
    horizon = tq_t'(60_000);
    host_dereg(8'd1);
    t0 = now64;
    repeat (8) @(posedge clk);
    if (llid_active[1]) fail("host deregistration not applied");
    expect_reg(REG_FLAG_DEREGISTER, 8'd1, onu_mac(1), 200);
    host_read(8'd1, 2'd3, data);
    if (data != 3) fail($sformatf("LLID_STATE[1] %0d after deregistration", data));
    host_dereg(8'd1);
    expect_no_reg(30);
    jump_tq = 20;
    do begin
      repeat (40) @(posedge clk);
      send(MSG_REPORT, 8'd0, 1'b0, onu_mac(0), '0, '0, 16'd200);
      send(MSG_REPORT, 8'd2, 1'b0, onu_mac(2), '0, '0, 16'd202);
      host_read(8'd1, 2'd3, data);
      drop_disc_reqs();
    end while (data == 3 && now64 - t0 < 60_000 + 6_400 + 3 * UNIT_TQ + 20_000);
    // Released once localTime[27:12] reaches ((t + max(horizon, timeout) + 6400) >> 12) + 1
    td = ((t0 + 60_000 + 6_400) / UNIT_TQ + 1) * UNIT_TQ;
    if (data != 0) fail("quarantined LLID not released");
    else if (now64 < td || now64 > td + 3000)
      fail($sformatf("LLID released by %0d TQ, rule gives %0d", now64, td));
    horizon = tq_t'(20_000);

    // ONU DEREGISTER REQUEST, REFUSED ACK, MISSING ACK
    $display("tb_disc: ONU requests");
    jump_tq = 0;
    send(MSG_REG_REQ, 8'd0, 1'b0, onu_mac(0), REQ_FLAG_DEREGISTER, '0, '0);
    expect_reg(REG_FLAG_DEREGISTER, 8'd0, onu_mac(0), 200);
    if (llid_active[0]) fail("ONU deregister request not applied");

    send(MSG_REG_REQ, '0, 1'b1, onu_mac(5), REQ_FLAG_REGISTER, '0, 16'd70);
    expect_reg(REG_FLAG_REGISTER, 8'd4, onu_mac(5), 200);
    repeat (15) @(posedge clk);
    drop_disc_reqs();
    expect_ack_req(8'd4, 200);
    repeat (10) @(posedge clk);
    send(MSG_REG_ACK, 8'd4, 1'b0, onu_mac(5), ACK_FLAG_NACK, 16'd4, 16'd70);
    expect_reg(REG_FLAG_DEREGISTER, 8'd4, onu_mac(5), 200);
    if (llid_active[4]) fail("refused ACK did not deregister");

    place_align = 1'b1;
    t0 = now64;
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(6), REQ_FLAG_REGISTER, '0, 16'd70);
    expect_reg(REG_FLAG_REGISTER, 8'd5, onu_mac(6), 200);

    // Before its ACK window is placed, LAST_SEEN holds the request's deadline
    host_read(8'd5, 2'd2, data);
    if (data != 32'((t0 / UNIT_TQ + TIMEOUT_TQ / UNIT_TQ + 2) % 65536))
      fail($sformatf("REGISTERING LAST_SEEN %0d, rule gives %0d", data,
                     (t0 / UNIT_TQ + TIMEOUT_TQ / UNIT_TQ + 2) % 65536));
    repeat (15) @(posedge clk);
    drop_disc_reqs();
    expect_ack_req(8'd5, 200);
    repeat (10) @(posedge clk);
    jump_tq = 5;
    place_align = 1'b0;
    // The deadline unit is (end + 1,000) / 4096, and the LLID goes at the
    // first sweep in a later unit.
    t0 = ((place_stop64[5] + 1000) / UNIT_TQ + 1) * UNIT_TQ;
    wait_inactive(8'd5, 3 * TIMEOUT_TQ, t1);
    if (t1 < t0 || t1 > t0 + PASS_CYCLES * (jump_tq + 1) + 20)
      fail($sformatf("missing ACK deregistered at %0d TQ, rule gives %0d", t1, t0));
    if (t1 <= place_stop64[5] + 1000) fail("missing ACK deregistered before the end plus 1,000");
    expect_reg(REG_FLAG_DEREGISTER, 8'd5, onu_mac(6), 200);

    // DENY WHEN NO LLID IS FREE
    $display("tb_disc: deny");
    jump_tq = 0;
    place_ahead = 30_000;
    begin
      free_left = 0;
      for (int i = 0; i < LLID_N; i++) begin
        host_read(llid_t'(i), 2'd3, data);
        if (data == 0) free_left++;
      end
      for (int i = 0; i < free_left; i++) begin
        send(MSG_REG_REQ, '0, 1'b1, onu_mac(100 + i), REQ_FLAG_REGISTER, '0, 16'd10);
        if (i % 16 == 15) begin
          repeat (60) @(posedge clk);
          reg_seen.delete();
          drop_disc_reqs();
          req_seen.delete();
        end
      end
      repeat (300) @(posedge clk);
      reg_seen.delete();
      req_seen.delete();
      if (llid_active != ({LLID_N{1'b1}} ^ (LLID_N'(1) << 0 | LLID_N'(1) << 4 | LLID_N'(1) << 5)))
        fail("free LLIDs were not all handed out");
      send(MSG_REG_REQ, '0, 1'b1, onu_mac(99), REQ_FLAG_REGISTER, '0, 16'd10);
      expect_reg(REG_FLAG_DENY, '0, onu_mac(99), 200);
      if (n_deny != 1) fail($sformatf("DENY counted %0d", n_deny));
    end

    // RESET IN MID-TRAFFIC
    $display("tb_disc: reset under traffic");
    fork
      send(MSG_REPORT, 8'd2, 1'b0, onu_mac(2), '0, '0, 16'd5);
      begin
        repeat (2) @(posedge clk);
        do_reset();
      end
    join
    for (int i = 0; i < LLID_N; i += 37) begin
      host_read(llid_t'(i), 2'd0, data);
      if (data != 0) fail("ONU_MAC not cleared by the sweep");
      host_read(llid_t'(i), 2'd2, data);
      if (data != 0) fail("LAST_SEEN not cleared by the sweep");
      host_read(llid_t'(i), 2'd3, data);
      if (data != 0) fail("LLID_STATE not cleared by reset");
    end
    if (!disc_hold) fail("discovery not held after the second reset");

    // MPCP TIMEOUT WITH NO OTHER TRAFFIC
    // The only registered LLID sends more REPORTs than the message FIFO holds,
    // then goes quiet while no other message arrives.
    $display("tb_disc: MPCP timeout of the last LLID heard");
    jump_tq = 20;
    while (disc_hold) @(posedge clk);
    jump_tq = 0;
    repeat (20) @(posedge clk);
    register(7, 8'd0);
    jump_tq = 2;
    for (int i = 0; i < 12; i++) begin
      last_sent = now64;
      send(MSG_REPORT, 8'd0, 1'b0, onu_mac(7), '0, '0, 16'd300);
    end
    // The unit takes a message within a few cycles, far less than 50 TQ
    last_taken = now64 + 50;
    wait_inactive(8'd0, TIMEOUT_TQ + 2 * timeout_slack(), td);
    if (!llid_active[0]) begin
      t0 = (last_sent / UNIT_TQ + TIMEOUT_TQ / UNIT_TQ + 2) * UNIT_TQ;
      t1 = (last_taken / UNIT_TQ + TIMEOUT_TQ / UNIT_TQ + 2) * UNIT_TQ
          + PASS_CYCLES * (jump_tq + 1) + 20;
      if (td < t0 || td > t1)
        fail($sformatf("last LLID heard deregistered at %0d TQ, rule gives %0d to %0d", td, t0, t1));
      expect_reg(REG_FLAG_DEREGISTER, 8'd0, onu_mac(7), 200);
    end

  endtask

  // QUARANTINE RELEASE TEST
  // LLID_STATE scan in the background, so that the scoreboard sees every
  // release while the main thread drives messages.
  logic scan_on;
  logic scan_busy;
  int   scan_passes;
  int   scan_free;  // FREE LLIDs in the last whole pass

  task automatic scan_states();
    logic [31:0] data;
    int free_count;
    scan_busy = 1'b1;
    while (scan_on) begin
      free_count = 0;
      for (int l = 0; l < LLID_N && scan_on; l++) begin
        host_read(llid_t'(l), 2'd3, data);
        if (data == 0) free_count++;
        if (l == LLID_N - 1) begin
          scan_free = free_count;
          scan_passes++;
        end
      end
    end
    scan_busy = 1'b0;
  endtask

  task automatic scan_start();
    scan_on = 1'b1;
    scan_passes = 0;
    fork
      scan_states();
    join_none
  endtask

  task automatic scan_stop();
    scan_on = 1'b0;
    while (scan_busy) @(negedge clk);
  endtask

  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      quiet = (req_valid || place_due || reg_valid) ? 0 : quiet + 1;
    end
  endtask

  task automatic run_quar_release();
    logic [31:0] data;
    longint t0;
    longint last_dereg_tq;
    int handed;
    int pass_mark;

    jump_tq = 20;
    while (disc_hold) @(posedge clk);
    jump_tq = 0;
    repeat (20) @(posedge clk);

    // FILL THE TABLE
    // LLIDs 0 to 7 register fully, the rest stay REGISTERING with their
    // REGISTER_ACK windows far ahead.
    $display("tb_disc: fill the table");
    place_ahead = 200_000;
    for (int i = 0; i < 8; i++) register(i, llid_t'(i));
    for (int i = 8; i < LLID_N; i++) begin
      send(MSG_REG_REQ, '0, 1'b1, onu_mac(i), REQ_FLAG_REGISTER, '0, 16'(i));
      if (i % 16 == 15) begin
        repeat (60) @(posedge clk);
        reg_seen.delete();
        req_seen.delete();
      end
    end
    wait_quiet();
    reg_seen.delete();
    req_seen.delete();
    if (llid_active != '1) fail("table not full after the fill");

    // TWO RELEASES WITH THE REGISTER PATH OPEN
    $display("tb_disc: host and ONU deregistration with the REGISTER path open");
    horizon = '0;
    host_dereg(8'd0);
    send(MSG_REG_REQ, 8'd1, 1'b0, onu_mac(1), REQ_FLAG_DEREGISTER, '0, '0);
    jump_tq = 20;
    t0 = now64;
    do begin
      for (int i = 2; i < 8; i++)
      send(MSG_REPORT, llid_t'(i), 1'b0, onu_mac(i), '0, '0, 16'(200 + i));
      repeat (200) @(posedge clk);
      host_read(8'd0, 2'd3, data);
      if (data == 0) host_read(8'd1, 2'd3, data);
    end while (data != 0 && now64 - t0 < TIMEOUT_TQ + 6_400 + 3 * UNIT_TQ);
    if (data != 0) fail("LLIDs 0 and 1 not released");
    for (int i = 2; i < 8; i++)
      send(MSG_REPORT, llid_t'(i), 1'b0, onu_mac(i), '0, '0, 16'(200 + i));
    jump_tq = 0;
    reg_seen.delete();

    // HOLD THE REGISTER PATH
    // Two registrations go first, so their REGISTERs sit ahead of every
    // deregister REGISTER. From here quarantine is the shortest the
    // configuration allows (horizon and ONU_TIMEOUT zero, 6,400 TQ).
    $display("tb_disc: deregistrations with the REGISTER path held");
    reg_ready_pct = 0;
    repeat (4) @(posedge clk);
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(300), REQ_FLAG_REGISTER, '0, 16'd30);
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(301), REQ_FLAG_REGISTER, '0, 16'd31);
    repeat (20) @(posedge clk);
    if (llid_active != '1) fail("LLIDs 0 and 1 not handed out again");
    cfg.onu_timeout = '0;
    send(MSG_REG_REQ, 8'd2, 1'b0, onu_mac(2), REQ_FLAG_DEREGISTER, '0, '0);
    send(MSG_REG_ACK, 8'd8, 1'b0, onu_mac(8), ACK_FLAG_NACK, 16'd8, 16'd8);
    host_dereg(8'd9);
    host_dereg(8'd10);

    // The sweeper times out LLIDs 3 to 7 and, once time passes their
    // deadlines, every REGISTERING LLID for its missing REGISTER_ACK.
    scan_start();
    jump_tq = 100;
    t0 = now64;
    while (llid_active != '0 && now64 - t0 < 2 * place_ahead) @(posedge clk);
    if (llid_active != '0) fail("not every LLID deregistered while the REGISTER path is held");
    last_dereg_tq = now64;
    jump_tq = 20;
    pass_mark = scan_passes;
    while (scan_passes < pass_mark + 3) @(posedge clk);
    if (reg_valid !== 1'b1) fail("REGISTER path held but no REGISTER offered");
    if (owed < LLID_N || now64 - last_dereg_tq < 6_400 + 2 * UNIT_TQ)
      fail($sformatf(
           "%0d REGISTERs owed %0d TQ after the last deregistration, the test needs more",
           owed,
           now64 - last_dereg_tq
           ));
    if (scan_free > REG_FIFO_DEPTH)
      fail($sformatf(
           "%0d LLIDs FREE with at most %0d deregister REGISTERs queued", scan_free, REG_FIFO_DEPTH
           ));
    $display("tb_disc: %0d REGISTERs owed, %0d LLIDs FREE after %0d TQ held", owed, scan_free,
             now64 - last_dereg_tq);

    // TRICKLE
    // A REGISTER leaves in about one cycle in twenty while new ONUs ask for
    // the LLIDs that come back. Requests come in bursts of eight, so they
    // wait in the message FIFO and meet every deregister REGISTER build on
    // the REGISTER FIFO's room.
    $display("tb_disc: REGISTER path trickles with new requests");
    reg_ready_pct = 5;
    place_ahead = 3000;
    jump_tq = 5;
    handed = handouts;
    for (int i = 0; i < 48; i++) begin
      send(MSG_REG_REQ, '0, 1'b1, onu_mac(400 + i), REQ_FLAG_REGISTER, '0, 16'(40 + i));
      if (i % 8 == 7) begin
        repeat (300 + rnd() % 200) @(posedge clk);
        reg_seen.delete();
        drop_disc_reqs();
        req_seen.delete();
      end
    end
    if (handouts - handed < 10)
      fail($sformatf("only %0d LLIDs handed out while the REGISTER path trickled", handouts - handed
           ));

    // DRAIN
    $display("tb_disc: drain");
    reg_ready_pct = 100;
    jump_tq = 20;
    t0 = now64;
    while ((llid_active != '0 || owed != 0) && now64 - t0 < 20 * TIMEOUT_TQ) begin
      @(posedge clk);
      req_seen.delete();
    end
    if (llid_active != '0 || owed != 0)
      fail($sformatf("drain left LLIDs active or %0d REGISTERs owed", owed));
    pass_mark = scan_passes;
    while (scan_free != LLID_N && scan_passes < pass_mark + 4) @(posedge clk);
    scan_stop();
    if (scan_free != LLID_N) fail($sformatf("only %0d LLIDs FREE after the drain", scan_free));
    reg_seen.delete();
    req_seen.delete();

    // EVERY LLID BACK ON THE LIST
    $display("tb_disc: every LLID handed out once");
    cfg.onu_timeout = tq_t'(TIMEOUT_TQ);
    horizon = tq_t'(20_000);
    place_ahead = 30_000;
    reg_ready_pct = 60;
    jump_tq = 0;
    handed = handouts;
    for (int i = 0; i < LLID_N; i++) begin
      send(MSG_REG_REQ, '0, 1'b1, onu_mac(500 + i), REQ_FLAG_REGISTER, '0, 16'd10);
      if (i % 16 == 15) begin
        repeat (60) @(posedge clk);
        reg_seen.delete();
        req_seen.delete();
      end
    end
    wait_quiet();
    reg_seen.delete();
    req_seen.delete();
    if (llid_active != '1 || handouts - handed != LLID_N)
      fail($sformatf("%0d LLIDs handed out after the drain", handouts - handed));
    n_deny = 0;
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(99), REQ_FLAG_REGISTER, '0, 16'd10);
    expect_reg(REG_FLAG_DENY, '0, onu_mac(99), 200);
    if (n_deny != 1) fail($sformatf("DENY counted %0d", n_deny));
    $display("tb_disc: %0d LLIDs handed out, %0d releases seen", handouts, releases);
  endtask


  // UPSTREAM RATES
  // Expected values follow the discovery unit's rules for 1.25 Gb/s ONUs:
  // the discovery rate sequence, the grant lengths with their floors, the
  // rate and FEC bits of each LLID and REGISTER, and the 1G ACK deadline.
  localparam logic [31:0] STATE_1G = 32'h4;
  localparam logic [31:0] STATE_FEC = 32'h8;

  task automatic send_rate(input mpcp_kind_e kind, input llid_t llid, input logic disc,
                           input logic [47:0] mac, input logic [7:0] flags, input logic [15:0] port,
                           input logic rate_1g);
    @(negedge clk);
    msg = '0;
    msg.kind = kind;
    msg.llid = llid;
    msg.disc = disc;
    msg.mac = mac;
    msg.flags = flags;
    msg.port = port;
    msg.rtt = 16'd300;
    msg.pending = 8'(llid);
    msg.rate_1g = rate_1g;
    msg_valid = 1'b1;
    while (!msg_ready) @(negedge clk);
    @(negedge clk);
    msg_valid = 1'b0;
  endtask

  function automatic longint larger(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint smaller(input longint a, input longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint disc_len_rule(input bit rate_1g);
    if (rate_1g)
      return larger(longint'(cfg.disc_len),
                    longint'(cfg.laser_on_1g) + longint'(cfg.sync_time_1g) + 51);
    return larger(longint'(cfg.disc_len),
                  smaller(longint'(cfg.laser_on) + longint'(cfg.sync_time) + 7, 65535));
  endfunction

  function automatic longint ack_len_rule(input bit rate_1g, input bit fec);
    if (rate_1g)
      return larger(longint'(cfg.ack_len),
                    longint'(cfg.laser_on_1g) + longint'(cfg.sync_time_1g) + (fec ? 102 : 84));
    return larger(longint'(cfg.ack_len),
                  smaller(longint'(cfg.laser_on) + longint'(cfg.sync_time) + 11, 65535));
  endfunction

  // Random overheads within the register clamps
  task automatic random_overheads();
    cfg.laser_on = 16'(rnd());
    cfg.sync_time = 16'(5 + rnd() % 65531);
    cfg.laser_on_1g = 16'(rnd() % 16384);
    cfg.sync_time_1g = 16'(4 + rnd() % 16380);
    cfg.disc_len = 16'(rnd() % 4 == 0 ? rnd() : rnd() % 400);
    cfg.ack_len = 16'(rnd() % 4 == 0 ? rnd() : rnd() % 400);
    if (rnd() % 3 == 0) begin
      cfg.laser_on = 16'(rnd() % 100);
      cfg.sync_time = 16'(5 + rnd() % 100);
      cfg.laser_on_1g = 16'(rnd() % 100);
      cfg.sync_time_1g = 16'(4 + rnd() % 100);
    end
  endtask

  task automatic next_req(input bit disc, output grant_req_t r, input int limit);
    int waited = 0;
    r = '0;
    while (waited < limit) begin
      while (req_seen.size() != 0 && req_seen[0].disc != disc) void'(req_seen.pop_front());
      if (req_seen.size() != 0) break;
      @(posedge clk);
      waited++;
    end
    if (req_seen.size() == 0) begin
      fail($sformatf("no %s grant request", disc ? "discovery" : "ACK"));
      return;
    end
    r = req_seen.pop_front();
  endtask

  task automatic expect_reg_rate(input logic [7:0] flags, input llid_t llid,
                                 input logic [47:0] mac, input logic rate_1g, input logic fec);
    reg_desc_t d;
    int waited = 0;
    while (reg_seen.size() == 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (reg_seen.size() == 0) begin
      fail($sformatf("no REGISTER with flags %0h for LLID %0d", flags, llid));
      return;
    end
    d = reg_seen.pop_front();
    if (d.flags != flags || d.mac != mac || (flags != REG_FLAG_DENY && d.llid != llid)
        || d.rate_1g != rate_1g || d.fec != fec)
      fail($sformatf(
           "REGISTER flags %0h LLID %0d rate %0b FEC %0b, expected %0h %0d %0b %0b",
           d.flags,
           d.llid,
           d.rate_1g,
           d.fec,
           flags,
           llid,
           rate_1g,
           fec
           ));
  endtask

  task automatic check_state(input llid_t llid, input logic [31:0] expected, input string when);
    logic [31:0] data;
    host_read(llid, 2'd3, data);
    if (data != expected)
      fail($sformatf("LLID_STATE[%0d] %0h %s, expected %0h", llid, data, when, expected));
    if (llid_rate_1g[llid] != expected[2] || llid_fec[llid] != expected[3])
      fail($sformatf("rate and FEC outputs of LLID %0d are %0b %0b %s", llid, llid_rate_1g[llid],
                     llid_fec[llid], when));
  endtask

  // One registration up to its ACK grant request; returns the LLID's state bits
  task automatic register_rate(input int onu, input llid_t llid, input logic rate_1g,
                               output logic [31:0] bits);
    grant_req_t r;
    logic fec;
    fec = rate_1g && cfg.fec_1g;
    bits = (rate_1g ? STATE_1G : '0) | (fec ? STATE_FEC : '0);
    req_seen.delete();
    send_rate(MSG_REG_REQ, '0, 1'b1, onu_mac(onu), REQ_FLAG_REGISTER, '0, rate_1g);
    expect_reg_rate(REG_FLAG_REGISTER, llid, onu_mac(onu), rate_1g, fec);
    check_state(llid, bits | 32'd1, "while REGISTERING");
    next_req(1'b0, r, 400);
    if (r.llid != llid || longint'(r.len) != ack_len_rule(rate_1g, fec) || !r.last || r.rate_1g)
      fail($sformatf(
           "ACK grant LLID %0d len %0d rate %0b, expected LLID %0d len %0d (1G %0b, FEC %0b)",
           r.llid,
           r.len,
           r.rate_1g,
           llid,
           ack_len_rule(rate_1g, fec),
           rate_1g,
           fec
           ));
  endtask

  task automatic run_rate_1g();
    grant_req_t r;
    logic [31:0] bits;
    logic [31:0] data;
    logic [1:0] rates[] = '{2'd2, 2'd2, 2'd2, 2'd2, 2'd1, 2'd1, 2'd2, 2'd2, 2'd0, 2'd0, 2'd2, 2'd2};
    bit last_10g;
    bit want_1g;
    longint t0, t1, margin;
    int free_left;
    int n_1g;

    // DISCOVERY RATES AND LENGTHS
    $display("tb_disc: discovery rates and lengths");
    cfg.laser_on = 16'd32;
    cfg.sync_time = 16'd50;
    cfg.laser_on_1g = 16'd32;
    cfg.sync_time_1g = 16'd54;
    cfg.disc_rate = rates[0];
    cfg.fec_1g = 1'b1;
    jump_tq = 20;
    last_10g = 1'b0;
    n_1g = 0;
    foreach (rates[i]) begin
      cfg.disc_rate = rates[i];
      next_req(1'b1, r, 4000);
      want_1g = rates[i] == 2'd0 ? 1'b0 : rates[i] == 2'd1 ? 1'b1 : last_10g;
      last_10g = !want_1g;
      n_1g += int'(want_1g);
      if (r.rate_1g != want_1g || longint'(r.len) != disc_len_rule(want_1g) || !r.last)
        fail($sformatf(
             "discovery request %0d with DISC_RATE %0d: rate %0b len %0d, expected %0b %0d",
             i,
             rates[i],
             r.rate_1g,
             r.len,
             want_1g,
             disc_len_rule(want_1g)
             ));
      random_overheads();
    end
    // Largest overheads: the 1G floor reaches 32,817 and the 10G floor holds at 65,535
    cfg.disc_rate = 2'd2;
    for (int i = 0; i < 4; i++) begin
      cfg.laser_on = 16'hFFFF;
      cfg.sync_time = 16'hFFFF;
      cfg.laser_on_1g = 16'd16_383;
      cfg.sync_time_1g = 16'd16_383;
      cfg.disc_len = 16'd200;
      next_req(1'b1, r, 4000);
      want_1g = last_10g;
      last_10g = !want_1g;
      if (r.rate_1g != want_1g || r.len != (want_1g ? 16'd32_817 : 16'd65_535))
        fail($sformatf("discovery request at the largest overheads: rate %0b len %0d", r.rate_1g,
                       r.len));
    end
    if (n_1g == 0) fail("no 1G discovery request");

    // REGISTRATION AT EACH RATE
    $display("tb_disc: registration at each rate");
    cfg.disc_rate = 2'd0;
    cfg.laser_on = 16'd32;
    cfg.sync_time = 16'd50;
    cfg.laser_on_1g = 16'd32;
    cfg.sync_time_1g = 16'd54;
    cfg.disc_len = 16'd200;
    cfg.ack_len = 16'd100;
    jump_tq = 0;
    for (int i = 0; i < 4; i++) check_state(llid_t'(i), '0, "after reset");
    // 1G with FEC at the reset values: 32 + 54 + 102 = 188 TQ
    register_rate(0, 8'd0, 1'b1, bits);
    send_rate(MSG_REG_ACK, 8'd0, 1'b0, onu_mac(0), ACK_FLAG_ACK, 16'd0, 1'b1);
    repeat (6) @(posedge clk);
    check_state(8'd0, bits | 32'd2, "once REGISTERED");
    // 1G without FEC, ACK_LEN the larger
    cfg.fec_1g = 1'b0;
    cfg.ack_len = 16'd300;
    register_rate(1, 8'd1, 1'b1, bits);
    send_rate(MSG_REG_ACK, 8'd1, 1'b0, onu_mac(1), ACK_FLAG_ACK, 16'd1, 1'b1);
    repeat (6) @(posedge clk);
    check_state(8'd1, bits | 32'd2, "once REGISTERED");
    // 10G while FEC_1G is set, its own floor the larger
    cfg.fec_1g = 1'b1;
    cfg.ack_len = 16'd100;
    cfg.laser_on = 16'd200;
    cfg.sync_time = 16'd100;
    register_rate(2, 8'd2, 1'b0, bits);
    send_rate(MSG_REG_ACK, 8'd2, 1'b0, onu_mac(2), ACK_FLAG_ACK, 16'd2, 1'b0);
    repeat (6) @(posedge clk);
    check_state(8'd2, 32'd2, "once REGISTERED");
    // 1G with FEC at the largest overheads
    cfg.laser_on_1g = 16'd16_383;
    cfg.sync_time_1g = 16'd16_383;
    register_rate(3, 8'd3, 1'b1, bits);
    send_rate(MSG_REG_ACK, 8'd3, 1'b0, onu_mac(3), ACK_FLAG_ACK, 16'd3, 1'b1);
    repeat (6) @(posedge clk);
    check_state(8'd3, bits | 32'd2, "once REGISTERED");
    for (int i = 0; i < 4; i++) begin
      send(MSG_REPORT, llid_t'(i), 1'b0, onu_mac(i), '0, '0, 16'(200 + i));
    end

    // MISSING REGISTER_ACK AT EACH RATE
    // The deadline unit is (end + 3,000) / 4096 for a 1G LLID and (end +
    // 1,000) / 4096 at 10G, and the LLID goes at the first sweep in a later unit.
    $display("tb_disc: missing REGISTER_ACK at each rate");
    cfg.laser_on = 16'd32;
    cfg.sync_time = 16'd50;
    cfg.laser_on_1g = 16'd32;
    cfg.sync_time_1g = 16'd54;
    for (int n = 0; n < 2; n++) begin
      logic rate_1g;
      llid_t llid;
      rate_1g = n == 0;
      llid = llid_t'(4 + n);
      margin = rate_1g ? 3000 : 1000;
      register_rate(10 + n, llid, rate_1g, bits);
      repeat (20) @(posedge clk);
      host_read(llid, 2'd2, data);
      if (data != 32'(((place_stop64[llid] + margin) / UNIT_TQ) % 65536))
        fail($sformatf("LAST_SEEN[%0d] %0d after the ACK window, rule gives %0d", llid, data,
                       ((place_stop64[llid] + margin) / UNIT_TQ) % 65536));
      jump_tq = 5;
      t0 = ((place_stop64[llid] + margin) / UNIT_TQ + 1) * UNIT_TQ;
      wait_inactive(llid, 3 * TIMEOUT_TQ, t1);
      jump_tq = 0;
      if (t1 < t0 || t1 > t0 + PASS_CYCLES * 6 + 20)
        fail($sformatf("missing ACK of LLID %0d deregistered at %0d TQ, rule gives %0d", llid, t1,
                       t0));
      if (t1 <= place_stop64[llid] + margin)
        fail($sformatf("missing ACK of LLID %0d deregistered %0d TQ after the window end", llid,
                       t1 - place_stop64[llid]));
      expect_reg_rate(REG_FLAG_DEREGISTER, llid, onu_mac(10 + n), rate_1g, rate_1g);
      check_state(llid, bits | 32'd3, "in QUARANTINE");
      for (int i = 0; i < 4; i++) begin
        send(MSG_REPORT, llid_t'(i), 1'b0, onu_mac(i), '0, '0, 16'(200 + i));
      end
    end

    // HOST DEREGISTRATION KEEPS THE BITS, RELEASE CLEARS THEM
    $display("tb_disc: release clears the rate and FEC bits");
    host_dereg(8'd0);
    expect_reg_rate(REG_FLAG_DEREGISTER, 8'd0, onu_mac(0), 1'b1, 1'b1);
    check_state(8'd0, STATE_1G | STATE_FEC | 32'd3, "in QUARANTINE");
    jump_tq = 20;
    t0 = now64;
    do begin
      repeat (40) @(posedge clk);
      for (int i = 1; i < 4; i++) send(MSG_REPORT, llid_t'(i), 1'b0, onu_mac(i), '0, '0, 16'd200);
      host_read(8'd0, 2'd3, data);
      drop_disc_reqs();
    end while (data != 0 && now64 - t0 < 4 * TIMEOUT_TQ);
    for (int i = 0; i < 6; i++) begin
      if (i != 1 && i != 2 && i != 3) check_state(llid_t'(i), '0, "after release");
    end
    check_state(8'd1, STATE_1G | 32'd2, "REGISTERED while others were released");
    check_state(8'd3, STATE_1G | STATE_FEC | 32'd2, "REGISTERED while others were released");
    jump_tq = 0;
    reg_seen.delete();
    req_seen.delete();

    // A DENY TAKES THE RATE OF ITS REQUEST
    $display("tb_disc: deny at each rate");
    place_ahead = 30_000;
    free_left = 0;
    for (int i = 0; i < LLID_N; i++) begin
      host_read(llid_t'(i), 2'd3, data);
      if (data == 0) free_left++;
    end
    for (int i = 0; i < free_left; i++) begin
      send(MSG_REG_REQ, '0, 1'b1, onu_mac(100 + i), REQ_FLAG_REGISTER, '0, 16'd10);
      if (i % 16 == 15) begin
        repeat (60) @(posedge clk);
        reg_seen.delete();
        req_seen.delete();
      end
    end
    wait_quiet();
    reg_seen.delete();
    req_seen.delete();
    if (llid_active != '1) fail("free LLIDs were not all handed out");
    send_rate(MSG_REG_REQ, '0, 1'b1, onu_mac(98), REQ_FLAG_REGISTER, '0, 1'b1);
    expect_reg_rate(REG_FLAG_DENY, '0, onu_mac(98), 1'b1, 1'b0);
    send_rate(MSG_REG_REQ, '0, 1'b1, onu_mac(99), REQ_FLAG_REGISTER, '0, 1'b0);
    expect_reg_rate(REG_FLAG_DENY, '0, onu_mac(99), 1'b0, 1'b0);
  endtask

  // FEC is asked only of 1G LLIDs
  always @(posedge clk) begin
    if (rst_n && (llid_fec & ~llid_rate_1g) != '0) fail("FEC output set for a 10G LLID");
  end

  // RATE TEST
  // Discovery requests are checked as the placer model takes them, against
  // the rate rule and the lengths of the unit notes. The configuration they
  // read changes only right after one is taken, far from the next.
  logic rate_check_on;
  logic disc_check_on;  // discovery requests against the rule and their lengths
  logic last_disc_10g;  // the last discovery request was for 10G ONUs
  int disc_taken[2];  // 10G, 1G
  int disc_len_checks;
  logic [LLID_N-1:0] active_prev;
  logic [LLID_N-1:0] took_rate;  // rate and FEC bits in the cycle an LLID was taken
  logic [LLID_N-1:0] took_fec;
  int takes_seen;

  function automatic int disc_len_expected(input logic is_1g);
    int sum;
    if (is_1g) sum = int'(cfg.laser_on_1g) + int'(cfg.sync_time_1g) + 51;
    else begin
      sum = int'(cfg.laser_on) + int'(cfg.sync_time) + 7;
      if (sum > 65535) sum = 65535;
    end
    return sum > int'(cfg.disc_len) ? sum : int'(cfg.disc_len);
  endfunction

  function automatic int ack_len_expected(input logic is_1g, input logic fec);
    int sum;
    if (is_1g) sum = int'(cfg.laser_on_1g) + int'(cfg.sync_time_1g) + (fec ? 102 : 84);
    else begin
      sum = int'(cfg.laser_on) + int'(cfg.sync_time) + 11;
      if (sum > 65535) sum = 65535;
    end
    return sum > int'(cfg.ack_len) ? sum : int'(cfg.ack_len);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      last_disc_10g <= 1'b0;
      active_prev <= '0;
    end else begin
      if (req_valid && req_ready && req.disc) begin
        logic want_1g;
        case (cfg.disc_rate)
          2'd0: want_1g = 1'b0;
          2'd1: want_1g = 1'b1;
          default: want_1g = last_disc_10g;
        endcase
        if (disc_check_on && req.rate_1g !== want_1g)
          fail($sformatf("discovery request for %0s ONUs with DISC_RATE %0d after a %0s request",
                         req.rate_1g ? "1G" : "10G", cfg.disc_rate, last_disc_10g ? "10G" : "1G or no"));
        if (disc_check_on && (int'(req.len) != disc_len_expected(req.rate_1g) || !req.last))
          fail($sformatf("%0s discovery request of %0d TQ, last %0b, expected %0d TQ", req.rate_1g ? "1G" : "10G",
                         req.len, req.last, disc_len_expected(req.rate_1g)));
        last_disc_10g <= !req.rate_1g;
        disc_taken[req.rate_1g]++;
        disc_len_checks++;
      end

      // An LLID leaves FREE with its bits written in the same cycle
      for (int l = 0; l < LLID_N; l++) begin
        if (llid_active[l] && !active_prev[l] && rate_check_on) begin
          took_rate[l] = llid_rate_1g[l];
          took_fec[l]  = llid_fec[l];
          takes_seen++;
        end
        if (llid_fec[l] && !llid_rate_1g[l]) fail($sformatf("LLID %0d has FEC without the 1G bit", l));
      end
      active_prev <= llid_active;
    end
  end

  task automatic send_at_rate(input mpcp_kind_e kind, input llid_t llid, input logic disc, input logic [47:0] mac,
                           input logic [7:0] flags, input logic [15:0] port, input logic [15:0] rtt,
                           input logic is_1g);
    @(negedge clk);
    msg = '0;
    msg.kind = kind;
    msg.llid = llid;
    msg.disc = disc;
    msg.mac = mac;
    msg.flags = flags;
    msg.port = port;
    msg.rtt = rtt;
    msg.pending = 8'(llid);
    msg.rate_1g = is_1g;
    msg_valid = 1'b1;
    while (!msg_ready) @(negedge clk);
    @(negedge clk);
    msg_valid = 1'b0;
  endtask

  // Next REGISTER with its rate and FEC fields
  task automatic expect_register_fields(input logic [7:0] flags, input llid_t llid, input logic [47:0] mac,
                                 input logic is_1g, input logic fec, output llid_t got);
    reg_desc_t d;
    int waited = 0;
    got = '0;
    while (reg_seen.size() == 0 && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    if (reg_seen.size() == 0) begin
      fail($sformatf("no REGISTER with flags %0h for MAC %h", flags, mac));
      return;
    end
    d = reg_seen.pop_front();
    got = d.llid;
    if (d.flags != flags || d.mac != mac || (flags != REG_FLAG_REGISTER && flags != REG_FLAG_DENY && d.llid != llid))
      fail($sformatf("REGISTER flags %0h LLID %0d MAC %h, expected %0h %0d %h", d.flags, d.llid, d.mac, flags, llid,
                     mac));
    if (d.rate_1g !== is_1g || d.fec !== fec)
      fail($sformatf("REGISTER flags %0h to LLID %0d carries 1G %0b FEC %0b, expected %0b %0b", d.flags, d.llid,
                     d.rate_1g, d.fec, is_1g, fec));
    if (flags == REG_FLAG_REGISTER && (took_rate[d.llid] !== is_1g || took_fec[d.llid] !== fec))
      fail($sformatf("LLID %0d left FREE with bits 1G %0b FEC %0b, expected %0b %0b", d.llid, took_rate[d.llid],
                     took_fec[d.llid], is_1g, fec));
  endtask

  // Next REGISTER_ACK grant request, discovery requests passed over
  task automatic expect_ack_len(input llid_t llid, input int len, output grant_req_t r);
    int waited = 0;
    r = '0;
    forever begin
      while (req_seen.size() == 0 && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      if (req_seen.size() == 0) begin
        fail($sformatf("no ACK grant request for LLID %0d", llid));
        return;
      end
      r = req_seen.pop_front();
      if (!r.disc) break;
    end
    if (r.llid != llid || int'(r.len) != len || !r.last || r.rate_1g)
      fail($sformatf("ACK grant request LLID %0d len %0d last %0b rate %0b, expected LLID %0d len %0d", r.llid, r.len,
                     r.last, r.rate_1g, llid, len));
  endtask

  // LLID_STATE against the unit's outputs, FREE with both bits clear
  task automatic check_state_bits(input llid_t llid, input logic [1:0] state, input logic is_1g, input logic fec,
                                  input string what);
    logic [31:0] data;
    host_read(llid, 2'd3, data);
    if (data != {28'd0, fec, is_1g, state})
      fail($sformatf("%s: LLID_STATE[%0d] %0h, expected state %0d 1G %0b FEC %0b", what, llid, data, state, is_1g,
                     fec));
    if (llid_rate_1g[llid] !== is_1g || llid_fec[llid] !== fec)
      fail($sformatf("%s: LLID %0d bits 1G %0b FEC %0b on the outputs, expected %0b %0b", what, llid,
                     llid_rate_1g[llid], llid_fec[llid], is_1g, fec));
  endtask

  // Registration through the REGISTER_ACK, with the ACK grant's length
  task automatic register_at_rate(input int onu, input logic is_1g, output llid_t llid);
    logic fec;
    grant_req_t r;
    fec = is_1g && cfg.fec_1g;
    send_at_rate(MSG_REG_REQ, '0, 1'b1, onu_mac(onu), REQ_FLAG_REGISTER, '0, 16'(100 + onu), is_1g);
    expect_register_fields(REG_FLAG_REGISTER, '0, onu_mac(onu), is_1g, fec, llid);
    check_state_bits(llid, 2'd1, is_1g, fec, "REGISTERING");
    expect_ack_len(llid, ack_len_expected(is_1g, fec), r);
    repeat (10) @(posedge clk);
    send_at_rate(MSG_REG_ACK, llid, 1'b0, onu_mac(onu), ACK_FLAG_ACK, 16'(llid), 16'(100 + onu), is_1g);
    repeat (6) @(posedge clk);
    if (!llid_registered[llid]) fail($sformatf("LLID %0d not REGISTERED after its ACK", llid));
    check_state_bits(llid, 2'd2, is_1g, fec, "REGISTERED");
  endtask

  // Waits for the next discovery request to be taken, then sets the
  // configuration that the following one reads
  task automatic after_disc_request(input logic [1:0] disc_rate, input int laser_on, input int sync_time,
                                    input int laser_on_1g, input int sync_time_1g, input int disc_len);
    int seen;
    int waited = 0;
    seen = disc_len_checks;
    while (disc_len_checks == seen && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    if (disc_len_checks == seen) fail("no discovery request");
    @(negedge clk);
    cfg.disc_rate    = disc_rate;
    cfg.laser_on     = 16'(laser_on);
    cfg.sync_time    = 16'(sync_time);
    cfg.laser_on_1g  = 16'(laser_on_1g);
    cfg.sync_time_1g = 16'(sync_time_1g);
    cfg.disc_len     = 16'(disc_len);
  endtask

  task automatic run_disc_rate();
    llid_t llid;
    llid_t got;
    llid_t ten[4];
    llid_t one[4];
    logic [31:0] data;
    longint t0;
    longint t1;
    longint deadline;
    grant_req_t r;
    int free_left;
    int onu;

    // DISCOVERY RATES
    // DISC_RATE 2 from the reset: the first window is for 10G ONUs
    $display("tb_disc: discovery rates");
    rate_check_on = 1'b1;
    disc_check_on = 1'b1;
    cfg.disc_period = 32'd3000;
    cfg.disc_rate = 2'd2;
    cfg.laser_on_1g = 16'd32;
    cfg.sync_time_1g = 16'd54;
    jump_tq = 20;
    while (disc_hold) @(posedge clk);
    jump_tq = 0;
    if (disc_taken[0] + disc_taken[1] != 0) fail("discovery request during the hold");
    after_disc_request(2'd2, 0, 0, 32, 54, 200);
    if (disc_taken[0] != 1 || disc_taken[1] != 0) fail("the first discovery request after reset is not for 10G");
    // In turn, then each rate alone, then writes that meet the flag both ways
    for (int k = 0; k < 5; k++) after_disc_request(2'd2, 0, 0, 32, 54, 200);
    after_disc_request(2'd1, 0, 0, 32, 54, 200);
    after_disc_request(2'd1, 0, 0, 32, 54, 200);
    after_disc_request(2'd2, 0, 0, 32, 54, 200);  // after a 1G window: 10G
    after_disc_request(2'd0, 0, 0, 32, 54, 200);
    after_disc_request(2'd0, 0, 0, 32, 54, 200);
    after_disc_request(2'd2, 0, 0, 32, 54, 200);  // after a 10G window: 1G
    after_disc_request(2'd2, 0, 0, 32, 54, 200);
    // Lengths: the floor DISC_LEN, each sum just above it, the 10G sum held
    // at 65,535 and the largest 1G sum
    after_disc_request(2'd2, 100, 94, 100, 50, 200);  // 10G 201, 1G 201
    after_disc_request(2'd2, 100, 93, 100, 49, 200);  // both at DISC_LEN
    after_disc_request(2'd2, 100, 93, 100, 49, 200);
    after_disc_request(2'd2, 65535, 65535, 16383, 16383, 200);
    after_disc_request(2'd2, 65535, 65535, 16383, 16383, 200);
    after_disc_request(2'd2, 40000, 25529, 16383, 16383, 65535);
    after_disc_request(2'd2, 0, 0, 32, 54, 300);
    after_disc_request(2'd2, 0, 0, 32, 54, 200);
    after_disc_request(2'd2, 0, 0, 32, 54, 200);
    if (disc_taken[0] < 8 || disc_taken[1] < 8)
      fail($sformatf("%0d 10G and %0d 1G discovery requests, the test needs more", disc_taken[0], disc_taken[1]));

    // REGISTRATION AT BOTH RATES
    // ACK lengths at the reset values, at sums past ACK_LEN and at the 10G
    // sum held at 65,535, each rate with and without FEC_1G
    $display("tb_disc: registration at both rates");
    after_disc_request(2'd0, 0, 0, 32, 54, 200);
    disc_check_on = 1'b0;
    onu = 0;
    for (int k = 0; k < 4; k++) begin
      case (k)
        0: {cfg.laser_on, cfg.sync_time, cfg.laser_on_1g, cfg.sync_time_1g} = {16'd32, 16'd50, 16'd32, 16'd54};
        1: {cfg.laser_on, cfg.sync_time, cfg.laser_on_1g, cfg.sync_time_1g} = {16'd32, 16'd58, 16'd10, 16'd6};
        2: {cfg.laser_on, cfg.sync_time, cfg.laser_on_1g, cfg.sync_time_1g} = {16'd65535, 16'd65535, 16'd16383, 16'd16383};
        default: {cfg.laser_on, cfg.sync_time, cfg.laser_on_1g, cfg.sync_time_1g} = {16'd0, 16'd89, 16'd0, 16'd16};
      endcase
      cfg.fec_1g = k[0];
      register_at_rate(onu, 1'b0, ten[k]);
      onu++;
      register_at_rate(onu, 1'b1, one[k]);
      onu++;
    end
    cfg.fec_1g = 1'b1;
    {cfg.laser_on, cfg.sync_time, cfg.laser_on_1g, cfg.sync_time_1g} = {16'd32, 16'd50, 16'd32, 16'd54};
    if (!(ack_len_expected(1'b1, 1'b0) == 170 && ack_len_expected(1'b1, 1'b1) == 188 &&
          ack_len_expected(1'b0, 1'b0) == 100))
      fail("reset-value ACK lengths are not those of the interface specification");

    // DEREGISTRATION CARRIES THE RATE, FREE CLEARS IT
    $display("tb_disc: deregistration and release of a 1G LLID");
    horizon = '0;
    cfg.onu_timeout = tq_t'(TIMEOUT_TQ);
    llid = one[1];  // registered with FEC
    host_dereg(llid);
    expect_register_fields(REG_FLAG_DEREGISTER, llid, onu_mac(3), 1'b1, 1'b1, got);
    check_state_bits(llid, 2'd3, 1'b1, 1'b1, "QUARANTINE");
    jump_tq = 20;
    t0 = now64;
    do begin
      repeat (100) @(posedge clk);
      for (int k = 0; k < 4; k++) begin
        if (k != 1) send(MSG_REPORT, one[k], 1'b0, onu_mac(2 * k + 1), '0, '0, 16'd200);
        send(MSG_REPORT, ten[k], 1'b0, onu_mac(2 * k), '0, '0, 16'd200);
      end
      host_read(llid, 2'd3, data);
      drop_disc_reqs();
    end while (data[1:0] != 2'd0 && now64 - t0 < TIMEOUT_TQ + 6_400 + 4 * UNIT_TQ + 40_000);
    jump_tq = 0;
    check_state_bits(llid, 2'd0, 1'b0, 1'b0, "FREE after quarantine");

    // The freed LLID is taken again by a 10G ONU, so it must read 10G
    reg_seen.delete();
    req_seen.delete();
    free_left = 0;
    for (int i = 0; i < LLID_N; i++) begin
      host_read(llid_t'(i), 2'd3, data);
      if (data[1:0] == 2'd0) begin
        free_left++;
        if (data[3:2] != 2'd0 || llid_rate_1g[i] || llid_fec[i]) fail($sformatf("FREE LLID %0d with rate bits", i));
      end
    end

    // DENY AT EACH RATE
    // Fill the free list with both rates and FEC_1G in turn, then a 1G and a
    // 10G REGISTER_REQ are denied at their own rate with FEC clear
    $display("tb_disc: %0d LLIDs free before the fill", free_left);
    place_ahead = 30_000;
    // FEC_1G changes only once every REGISTER of the previous batch is out,
    // because it is read when a REGISTER_REQ takes its LLID
    for (int first = 0; first < free_left; first += 16) begin
      int batch;
      int waited;
      batch = free_left - first < 16 ? free_left - first : 16;
      cfg.fec_1g = first % 32 == 0;
      for (int i = first; i < first + batch; i++)
        send_at_rate(MSG_REG_REQ, '0, 1'b1, onu_mac(100 + i), REQ_FLAG_REGISTER, '0, 16'd10, 1'(i % 3 == 0));
      waited = 0;
      while (reg_seen.size() < batch && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (reg_seen.size() != batch) fail($sformatf("%0d REGISTERs for a batch of %0d", reg_seen.size(), batch));
      while (reg_seen.size() != 0) begin
        reg_desc_t d;
        d = reg_seen.pop_front();
        onu = int'(d.mac - onu_mac(100)) / 7;
        if (d.flags != REG_FLAG_REGISTER || onu < first || onu >= first + batch) begin
          fail($sformatf("REGISTER flags %0h to MAC %h in the fill is not a grant of this batch", d.flags, d.mac));
        end else if (d.rate_1g !== 1'(onu % 3 == 0) || d.fec !== (1'(onu % 3 == 0) && cfg.fec_1g) ||
                     took_rate[d.llid] !== d.rate_1g || took_fec[d.llid] !== d.fec) begin
          fail($sformatf("fill: REGISTER to LLID %0d 1G %0b FEC %0b, bits when taken %0b %0b, FEC_1G %0b", d.llid,
                         d.rate_1g, d.fec, took_rate[d.llid], took_fec[d.llid], cfg.fec_1g));
        end
      end
      drop_disc_reqs();
      req_seen.delete();
    end
    if (llid_active != '1) fail("free LLIDs were not all handed out");
    cfg.fec_1g = 1'b1;
    send_at_rate(MSG_REG_REQ, '0, 1'b1, onu_mac(97), REQ_FLAG_REGISTER, '0, 16'd10, 1'b1);
    expect_register_fields(REG_FLAG_DENY, '0, onu_mac(97), 1'b1, 1'b0, got);
    send_at_rate(MSG_REG_REQ, '0, 1'b1, onu_mac(98), REQ_FLAG_REGISTER, '0, 16'd10, 1'b0);
    expect_register_fields(REG_FLAG_DENY, '0, onu_mac(98), 1'b0, 1'b0, got);
    if (n_deny != 2) fail($sformatf("DENY counted %0d", n_deny));

    // MISSING 1G REGISTER_ACK
    // After a reset, a 1G LLID whose REGISTER_ACK never comes is deregistered
    // at the first sweep in a unit after its window end plus 3,000 TQ
    $display("tb_disc: missing 1G REGISTER_ACK");
    do_reset();
    for (int i = 0; i < LLID_N; i += 51) check_state_bits(llid_t'(i), 2'd0, 1'b0, 1'b0, "after reset");
    if (llid_rate_1g != '0 || llid_fec != '0) fail("rate bits set after reset");
    jump_tq = 20;
    while (disc_hold) @(posedge clk);
    jump_tq = 0;
    repeat (20) @(posedge clk);
    drop_disc_reqs();
    place_ahead = 3000;
    for (int k = 0; k < 2; k++) begin
      cfg.fec_1g = k[0];
      place_align = 1'b1;
      place_align_tq = 2000;  // window end plus 1,000 and plus 3,000 TQ fall in different units
      send_at_rate(MSG_REG_REQ, '0, 1'b1, onu_mac(200 + k), REQ_FLAG_REGISTER, '0, 16'd70, 1'b1);
      expect_register_fields(REG_FLAG_REGISTER, '0, onu_mac(200 + k), 1'b1, 1'(k), llid);
      expect_ack_len(llid, ack_len_expected(1'b1, 1'(k)), r);
      repeat (20) @(posedge clk);
      place_align = 1'b0;
      // LAST_SEEN then holds the unit of the window end plus 3,000 TQ
      host_read(llid, 2'd2, data);
      deadline = place_stop64[llid] + 3000;
      if (data != 32'((deadline / UNIT_TQ) % 65536))
        fail($sformatf("1G REGISTERING LAST_SEEN %0d, rule gives %0d", data, (deadline / UNIT_TQ) % 65536));
      jump_tq = 5;
      t0 = (deadline / UNIT_TQ + 1) * UNIT_TQ;
      wait_inactive(llid, 3 * TIMEOUT_TQ, t1);
      if (t1 < t0 || t1 > t0 + PASS_CYCLES * (jump_tq + 1) + 20)
        fail($sformatf("missing 1G ACK deregistered at %0d TQ, rule gives %0d", t1, t0));
      if (t1 <= place_stop64[llid] + 3000 || t1 > place_stop64[llid] + 11_100 + PASS_CYCLES * (jump_tq + 1))
        fail($sformatf("missing 1G ACK deregistered %0d TQ after the window end", t1 - place_stop64[llid]));
      expect_register_fields(REG_FLAG_DEREGISTER, llid, onu_mac(200 + k), 1'b1, 1'(k), got);
      jump_tq = 0;
      drop_disc_reqs();
    end

    $display("tb_disc: %0d discovery requests checked (%0d 10G, %0d 1G), %0d LLIDs taken", disc_len_checks,
             disc_taken[0], disc_taken[1], takes_seen);
    if (takes_seen < 200) fail("too few LLIDs taken");
  endtask

  // LARGEST TIMEOUT AND HORIZON TEST
  // ONU_TIMEOUT at its largest value and a REGISTER_ACK window near the
  // largest schedule horizon bring the 16-bit last-seen and release compares
  // to the edge of their half range. Time runs fast up to each edge and at its
  // own pace across it. LLID 1 reports now and then to stay REGISTERED.
  localparam longint TIMEOUT_MAX_TQ = (longint'(1) << 27) - (longint'(1) << 14);
  localparam longint KEEP_TQ = 40_000_000;
  localparam longint HORIZON_TQ = 107_000_000;  // list full of the longest windows
  localparam longint MISSING_ACK_LATEST_TQ = 9_100;
  localparam longint TIMEOUT_LATEST_TQ = 13_200;
  localparam longint QUAR_EXTRA_TQ = 6_400;
  longint keep_last;

  // Runs time at jump TQ a cycle up to target, or until the LLID leaves
  // its state, keeping LLID 1 alive on the way.
  task automatic run_until(input longint target, input int jump, input llid_t llid);
    jump_tq = jump;
    while (now64 < target && llid_active[llid]) begin
      @(posedge clk);
      if (llid_active[1] && now64 - keep_last >= KEEP_TQ) begin
        send(MSG_REPORT, 8'd1, 1'b0, onu_mac(1), '0, '0, 16'd201);
        keep_last = now64;
      end
    end
    jump_tq = 0;
  endtask

  // Runs time up to a fixed distance before a limit, then slowly across it
  task automatic approach(input longint limit, input llid_t llid);
    run_until(limit - 2_000_000, 100_000, llid);
    run_until(limit - 20_000, 50, llid);
  endtask

  task automatic wait_state(input llid_t llid, input logic [1:0] state, input longint limit_tq,
                            output longint at64);
    logic [31:0] data;
    longint start = now64;
    do begin
      repeat (40) @(posedge clk);
      host_read(llid, 2'd3, data);
    end while (data[1:0] != state && now64 - start < limit_tq);
    at64 = now64;
    if (data[1:0] != state)
      fail($sformatf("LLID %0d in state %0d, not %0d, after %0d TQ", llid, data[1:0], state,
                     limit_tq));
  endtask

  task automatic run_largest();
    logic [31:0] data;
    longint t0, td, tr, tf, limit, unit_req, deadline;
    llid_t llid;

    jump_tq = 20;
    while (disc_hold) @(posedge clk);
    jump_tq = 0;
    repeat (20) @(posedge clk);
    cfg.disc_en = 1'b0;
    cfg.onu_timeout = '1;
    repeat (4) @(posedge clk);

    // MPCP TIMEOUT
    $display("tb_disc: MPCP timeout at the largest ONU_TIMEOUT");
    register(0, 8'd0);
    register(1, 8'd1);
    keep_last = now64;
    t0 = ack_time64[0];
    approach(t0 + TIMEOUT_MAX_TQ, 8'd0);
    if (!llid_active[0])
      fail($sformatf("silent LLID deregistered %0d TQ after its ACK", now64 - t0));
    run_until(t0 + TIMEOUT_MAX_TQ + TIMEOUT_LATEST_TQ + 2 * UNIT_TQ, 0, 8'd0);
    td = now64;
    if (llid_active[0]) fail("silent LLID not deregistered at the largest ONU_TIMEOUT");
    else if (td - t0 <= TIMEOUT_MAX_TQ || td - t0 > TIMEOUT_MAX_TQ + TIMEOUT_LATEST_TQ)
      fail($sformatf("silent LLID deregistered %0d TQ after its ACK, timeout %0d", td - t0,
                     TIMEOUT_MAX_TQ));
    if (!llid_active[1]) fail("reporting LLID deregistered");

    // QUARANTINE
    // LLID 1 is deregistered late in a last-seen unit, where its release
    // lands 32,767 units ahead, the most that the signed compare takes.
    $display("tb_disc: quarantine at the largest ONU_TIMEOUT");
    while (now64 % UNIT_TQ < 3000 || now64 % UNIT_TQ > 3500) @(posedge clk);
    host_dereg(8'd1);
    while (llid_active[1]) @(posedge clk);
    tr = now64;
    $display("tb_disc: LLID 1 deregistered %0d TQ into its unit", tr % UNIT_TQ);
    for (int l = 0; l < 2; l++) begin
      host_read(llid_t'(l), 2'd3, data);
      if (data[1:0] != 2'd3)
        fail($sformatf("LLID %0d in state %0d right after its deregistration", l, data[1:0]));
    end
    limit = td + TIMEOUT_MAX_TQ + QUAR_EXTRA_TQ;
    jump_tq = 100_000;
    while (now64 < limit - 2_000_000) begin
      repeat (5) @(posedge clk);
      host_read(8'd1, 2'd3, data);
      if (data[1:0] != 2'd3) begin
        fail($sformatf("LLID 1 left quarantine %0d TQ after its deregistration", now64 - tr));
        break;
      end
    end
    jump_tq = 50;
    while (now64 < limit - 20_000) @(posedge clk);
    jump_tq = 0;
    wait_state(8'd0, 2'd0, 20_000 + 3 * UNIT_TQ, tf);
    if (tf - td > TIMEOUT_MAX_TQ + QUAR_EXTRA_TQ + 2 * UNIT_TQ)
      fail($sformatf("LLID 0 released %0d TQ after its timeout", tf - td));
    wait_state(8'd1, 2'd0, tr - td + 3 * UNIT_TQ, tf);
    if (tf - tr > TIMEOUT_MAX_TQ + QUAR_EXTRA_TQ + 2 * UNIT_TQ)
      fail($sformatf("LLID 1 released %0d TQ after its deregistration", tf - tr));

    // REGISTER_ACK WINDOW NEAR THE LARGEST HORIZON
    // The free list hands out LLID 2 next, and its window ends HORIZON_TQ
    // ahead. No REGISTER_ACK comes.
    $display("tb_disc: REGISTER_ACK window near the largest horizon");
    reg_seen.delete();
    req_seen.delete();
    place_ahead = int'(HORIZON_TQ);
    horizon = tq_t'(HORIZON_TQ + 100_000);
    llid = 8'd2;
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(2), REQ_FLAG_REGISTER, '0, 16'd102);
    expect_reg(REG_FLAG_REGISTER, llid, onu_mac(2), 200);
    repeat (15) @(posedge clk);
    expect_ack_req(llid, 200);
    repeat (20) @(posedge clk);
    limit = place_stop64[llid] + 1_000;
    approach(limit, llid);
    if (!llid_active[llid])
      fail($sformatf("LLID %0d deregistered %0d TQ before its window end", llid,
                     place_stop64[llid] - now64));
    run_until(limit + MISSING_ACK_LATEST_TQ, 0, llid);
    if (llid_active[llid]) fail("missing REGISTER_ACK not found after the far window");
    else if (now64 <= limit || now64 > place_stop64[llid] + MISSING_ACK_LATEST_TQ)
      fail($sformatf("missing REGISTER_ACK found %0d TQ after the window end",
                     now64 - place_stop64[llid]));

    // REGISTER_REQ DEADLINE
    // The ACK grant is never placed, so the deadline stays the REGISTER_REQ's
    // unit plus ONU_TIMEOUT / 4,096 plus 2, with the clamped timeout.
    $display("tb_disc: REGISTER_REQ deadline at the largest ONU_TIMEOUT");
    repeat (200) @(posedge clk);
    reg_seen.delete();
    req_block = 1'b1;
    place_ahead = 3000;
    horizon = tq_t'(20_000);
    llid = 8'd3;
    unit_req = now64 / UNIT_TQ;
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(3), REQ_FLAG_REGISTER, '0, 16'd103);
    expect_reg(REG_FLAG_REGISTER, llid, onu_mac(3), 200);
    host_read(llid, 2'd2, data);
    // The REGISTER_REQ is taken in the unit of the send or the next one
    deadline = unit_req + TIMEOUT_MAX_TQ / UNIT_TQ + 2 + longint'(16'(data[15:0]
        - 16'(unit_req + TIMEOUT_MAX_TQ / UNIT_TQ + 2)));
    if (deadline > unit_req + TIMEOUT_MAX_TQ / UNIT_TQ + 3)
      fail($sformatf("LAST_SEEN of the REGISTERING LLID %0d reads %0d, REGISTER_REQ unit %0d",
                     llid, data[15:0], 16'(unit_req)));
    limit = (deadline + 1) * UNIT_TQ;
    approach(limit, llid);
    if (!llid_active[llid])
      fail($sformatf("LLID %0d deregistered %0d TQ before its deadline unit", llid,
                     limit - now64));
    run_until(limit + 2 * UNIT_TQ, 0, llid);
    if (llid_active[llid]) fail("REGISTER_REQ deadline not found");
    else if (now64 < limit || now64 > limit + PASS_CYCLES)
      fail($sformatf("REGISTER_REQ deadline found %0d TQ past its unit", now64 - limit));
    req_block = 1'b0;
    repeat (100) @(posedge clk);
    req_seen.delete();
  endtask

  // DISCOVERY TIMING
  // A discovery request is loaded in the cycle before o_req_valid rises, so
  // its load time and cycle are those of the cycle before.
  localparam longint HOLD_EXTRA_TQ = 6400;

  logic timing_on;
  logic sweep_prev;
  logic hold_prev;
  logic req_valid_prev;
  longint now64_prev;
  longint sweep_end64;  // TQ of the first cycle after the sweep
  longint hold_end64;  // TQ of the first cycle with the hold low
  longint hold_end_cycle;
  longint disc_place_cycle;
  longint disc_load64[$];
  longint disc_load_cycle[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_end64 = -1;
      sweep_prev = 1'b1;
      hold_prev = 1'b1;
      req_valid_prev = 1'b0;
    end else begin
      if (sweep_prev && !sweep_busy) sweep_end64 = now64;
      if (hold_prev && !disc_hold) begin
        hold_end64 = now64;
        hold_end_cycle = cycle;
      end
      if (req_valid && !req_valid_prev && req.disc) begin
        disc_load64.push_back(now64_prev);
        disc_load_cycle.push_back(cycle - 1);
        if (timing_on && disc_hold) fail("discovery request during the reset hold");
      end
      if (place_valid && place.disc) disc_place_cycle = cycle;
      sweep_prev = sweep_busy;
      hold_prev = disc_hold;
      req_valid_prev = req_valid;
    end
    now64_prev = now64;
  end

  task automatic wait_sweep_end();
    while (sweep_end64 < 0) @(negedge clk);
  endtask

  // Runs time up to target TQ, fast while far from it and at the normal rate
  // over its last 160 TQ, so that no compare is jumped over. Stops early at a
  // new discovery request or a change of the hold.
  task automatic run_to(input longint target);
    int loads;
    logic held;
    longint left;
    loads = disc_load64.size();
    held  = disc_hold;
    @(negedge clk);
    while (now64 < target && disc_load64.size() == loads && disc_hold == held) begin
      left = target - now64;
      jump_tq = left > 160 ? int'(smaller(left / 8, 64'd1 << 26)) : 0;
      @(negedge clk);
    end
    jump_tq = 0;
    // The monitor records an event at the end of its cycle
    @(negedge clk);
  endtask

  // RESET HOLD TEST
  // One reset with ONU_TIMEOUT written before the sweep ends, and changed at
  // change_at TQ after the sweep unless that is zero. The hold must end
  // hold_tq after the sweep, or two cycles after a change that leaves it
  // past its new end. The hold falls in the cycle after the first one at or
  // past its end, and time moves 0 or 1 TQ a cycle there, so the end is
  // 0 or 1 TQ late.
  task automatic hold_case(input tq_t timeout, input longint change_at, input tq_t changed,
                           input longint hold_tq);
    longint start;
    longint change_cycle;
    int loads;

    $display("tb_disc: ONU_TIMEOUT %0d, changed to %0d at %0d TQ, hold of %0d TQ", timeout, changed,
             change_at, hold_tq);
    jump_tq = 0;
    cfg.onu_timeout = timeout;
    do_reset();
    wait_sweep_end();
    start = sweep_end64;
    loads = disc_load64.size();
    // At the normal rate over the first 6,500 TQ, where a wrapped limit would end the hold
    repeat (8200) @(negedge clk);
    if (!disc_hold) begin
      fail($sformatf("hold ended %0d TQ after the sweep, expected %0d", hold_end64 - start, hold_tq));
      return;
    end

    if (change_at != 0) begin
      run_to(start + change_at);
      if (!disc_hold) begin
        fail($sformatf("hold ended %0d TQ after the sweep, before the change", hold_end64 - start));
        return;
      end
      cfg.onu_timeout = changed;
      change_cycle = cycle;
      repeat (4) @(negedge clk);
    end

    if (hold_tq <= change_at) begin
      if (disc_hold) fail("hold did not end after a timeout below the time already held");
      else if (hold_end_cycle != change_cycle + 2)
        fail($sformatf("hold ended %0d cycles after the lower timeout, expected 2",
                       hold_end_cycle - change_cycle));
    end else begin
      run_to(start + hold_tq - 200);
      if (!disc_hold) begin
        fail($sformatf("hold ended %0d TQ after the sweep, expected %0d", hold_end64 - start, hold_tq));
        return;
      end
      // A REGISTER_REQ just before the end is still dropped
      send(MSG_REG_REQ, '0, 1'b1, onu_mac(20), REQ_FLAG_REGISTER, '0, 16'd50);
      expect_no_reg(40);
      run_to(start + hold_tq + 20);
      if (disc_hold) begin
        fail($sformatf("hold still set %0d TQ after the sweep, expected %0d", now64 - start, hold_tq));
        return;
      end
      if (hold_end64 - start < hold_tq || hold_end64 - start > hold_tq + 1)
        fail($sformatf("hold ended %0d TQ after the sweep, expected %0d", hold_end64 - start, hold_tq));
    end

    // The first window at once, and LLIDs handed out again
    repeat (4) @(negedge clk);
    if (disc_load64.size() != loads + 1) fail("no discovery request right after the hold");
    else if (disc_load_cycle[loads] != hold_end_cycle)
      fail($sformatf("first discovery request %0d cycles after the hold", disc_load_cycle[loads] - hold_end_cycle));
    send(MSG_REG_REQ, '0, 1'b1, onu_mac(21), REQ_FLAG_REGISTER, '0, 16'd50);
    expect_reg(REG_FLAG_REGISTER, 8'd0, onu_mac(21), 200);
  endtask

  task automatic run_hold_timeout();
    longint hold_max;
    timing_on = 1'b1;
    hold_max  = TIMEOUT_MAX_TQ + HOLD_EXTRA_TQ;
    hold_case(32'hFFFF_E73A, 0, '0, hold_max);  // 2^32 - 6,342
    hold_case(32'hFFFF_FFFF, 0, '0, hold_max);
    hold_case(tq_t'(TIMEOUT_MAX_TQ + 1), 0, '0, hold_max);
    hold_case(32'h8000_0000, 0, '0, hold_max);
    hold_case(tq_t'(TIMEOUT_MAX_TQ), 0, '0, hold_max);
    hold_case(32'd3_125_000, 0, '0, 3_131_400);
    hold_case(32'hFFFF_FFFF, 50_000_000, 32'd20_000_000, 20_006_400);
    hold_case(32'hFFFF_FFFF, 50_000_000, 32'd100_000_000, 100_006_400);
    hold_case(32'd3_125_000, 3_000_000, 32'hFFFF_FFFF, hold_max);
    cfg.onu_timeout = tq_t'(TIMEOUT_TQ);
  endtask

  // DISCOVERY PERIOD TEST
  // The next discovery request is loaded DISC_PERIOD after the last one, or
  // 1 TQ later: the due flag is set in the cycle after the elapsed time
  // reaches the period and the request is loaded in the next, with time
  // moving 0 or 1 TQ a cycle.
  task automatic expect_period(input longint period);
    int loads;
    int waited;
    longint from;
    loads = disc_load64.size();
    from = disc_load64[loads-1];
    // At the normal rate first, where an early window would come
    repeat (40) @(negedge clk);
    if (disc_load64.size() == loads) run_to(from + period);
    waited = 0;
    while (disc_load64.size() == loads && waited < 10) begin
      @(negedge clk);
      waited++;
    end
    if (disc_load64.size() == loads)
      fail($sformatf("no discovery request %0d TQ after the last, DISC_PERIOD %0d", now64 - from, period));
    else if (disc_load64[loads] - from < period || disc_load64[loads] - from > period + 1)
      fail($sformatf("discovery request %0d TQ after the last, DISC_PERIOD %0d", disc_load64[loads] - from,
                     period));
  endtask

  // Waits for the next discovery request after a write of DISC_PERIOD, which
  // comes by the new period or, when that is longer, by the old one
  task automatic next_load(input longint period, input longint old_period);
    int loads;
    longint from;
    loads = disc_load64.size();
    from = disc_load64[loads-1];
    run_to(from + period + 2);
    if (disc_load64.size() == loads) run_to(from + old_period + 2);
    repeat (4) @(negedge clk);
    if (disc_load64.size() == loads) fail($sformatf("no discovery request after DISC_PERIOD %0d", period));
  endtask

  // DISC_EN is set in cycle `at` while discovery is due: the request is loaded in that cycle
  task automatic expect_at_once(input longint at, input string what);
    int loads;
    loads = disc_load64.size();
    repeat (4) @(negedge clk);
    if (disc_load64.size() != loads + 1) fail($sformatf("no discovery request at once %s", what));
    else if (disc_load_cycle[loads] != at)
      fail($sformatf("discovery request %0d cycles after DISC_EN %s", disc_load_cycle[loads] - at, what));
  endtask

  task automatic run_disc_period();
    longint periods[] = '{
        20_000,
        1_000_000,
        (64'd1 << 31) - 1,
        64'd1 << 31,
        (64'd1 << 31) + 1,
        32'hC000_0000,
        32'hFFFF_FFFF,
        0
    };
    longint old_period;
    longint at;
    longint from;
    int loads;

    timing_on = 1'b1;

    // DISC_EN clear at the end of the hold: the first window when it is set
    $display("tb_disc: DISC_EN set after the hold");
    cfg.disc_en = 1'b0;
    wait_sweep_end();
    loads = disc_load64.size();
    run_to(sweep_end64 + TIMEOUT_TQ + HOLD_EXTRA_TQ + 20);
    if (disc_hold) fail("hold did not end");
    run_to(now64 + 100_000);
    if (disc_load64.size() != loads) fail("discovery request with DISC_EN clear");
    cfg.disc_en = 1'b1;
    at = cycle;
    expect_at_once(at, "after the hold");

    // EVERY PERIOD
    old_period = longint'(cfg.disc_period);
    foreach (periods[i]) begin
      $display("tb_disc: DISC_PERIOD %0d", periods[i]);
      @(negedge clk);
      cfg.disc_period = tq_t'(periods[i]);
      next_load(periods[i], old_period);
      if (periods[i] == 0) begin
        // Back to back: each request is loaded in the cycle after the last one's placement
        for (int k = 0; k < 8; k++) begin
          loads = disc_load64.size();
          run_to(now64 + 200);
          if (disc_load64.size() == loads) fail("no discovery request with DISC_PERIOD 0");
          else if (disc_load_cycle[loads] != disc_place_cycle + 1)
            fail($sformatf("discovery request %0d cycles after the last placement with DISC_PERIOD 0",
                           disc_load_cycle[loads] - disc_place_cycle));
        end
      end else begin
        expect_period(periods[i]);
        expect_period(periods[i]);
      end
      old_period = periods[i];
      drop_disc_reqs();
    end

    // DISC_EN CLEARED AND SET
    // A short clear keeps the period. A clear of more than the period, or
    // of more than 2^32 TQ, gives a window as soon as it is set.
    $display("tb_disc: DISC_EN cleared and set");
    @(negedge clk);
    cfg.disc_period = 32'd1_000_000;
    next_load(1_000_000, 0);
    expect_period(1_000_000);
    cfg.disc_en = 1'b0;
    repeat (2) @(negedge clk);
    cfg.disc_en = 1'b1;
    expect_period(1_000_000);

    loads = disc_load64.size();
    from = disc_load64[loads-1];
    cfg.disc_en = 1'b0;
    run_to(from + 3_000_000);
    cfg.disc_en = 1'b1;
    at = cycle;
    expect_at_once(at, "after 3,000,000 TQ clear");

    loads = disc_load64.size();
    from = disc_load64[loads-1];
    cfg.disc_en = 1'b0;
    run_to(from + (64'd1 << 32) + 500_000);
    cfg.disc_en = 1'b1;
    at = cycle;
    expect_at_once(at, "after a clear of more than 2^32 TQ");
    expect_period(1_000_000);
    drop_disc_reqs();
  endtask

  // TEST
  initial begin
    longint seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    errors = 0;
    cycle = 0;
    jump_tq = 0;
    n_reg_done = 0;
    n_dereg = 0;
    n_deny = 0;
    place_ahead = 3000;
    place_align = 1'b0;
    place_align_tq = 500;
    reg_ready_pct = 60;
    horizon = tq_t'(20_000);
    cfg = '0;
    cfg.disc_en = 1'b1;
    cfg.disc_period = 32'd20_000;
    cfg.disc_len = 16'd200;
    cfg.onu_timeout = tq_t'(TIMEOUT_TQ);
    cfg.ack_len = 16'd100;
    scan_on = 1'b0;
    scan_busy = 1'b0;
    req_block = 1'b0;
    rate_check_on = 1'b0;
    disc_check_on = 1'b0;
    timing_on = 1'b0;
    disc_taken = '{0, 0};
    disc_len_checks = 0;
    took_rate = '0;
    took_fec = '0;
    takes_seen = 0;
    scan_passes = 0;
    scan_free = 0;
    msg_valid = 1'b0;
    host_valid = 1'b0;
    host = '0;
    hdereg_valid = 1'b0;
    hdereg_llid = '0;
    msg = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (sweep_busy) @(posedge clk);

    case (test_name)
      "smoke": run_smoke();
      "quar_release": run_quar_release();
      "rate_1g": run_rate_1g();
      "disc_rate": run_disc_rate();
      "largest": run_largest();
      "hold_timeout": run_hold_timeout();
      "disc_period": run_disc_period();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    errors += owner_errors;

    $display("tb_disc: %0d registrations, %0d deregistrations, %0d denials", n_reg_done, n_dereg,
             n_deny);
    $display("tb_disc: %0d errors", errors);
    if (errors == 0) $display("tb_disc: PASS");
    else $error("tb_disc: FAIL");
    $finish;
  end

  // Watchdog
  initial begin
    #20ms;
    $error("tb_disc: watchdog");
    $finish;
  end

endmodule
