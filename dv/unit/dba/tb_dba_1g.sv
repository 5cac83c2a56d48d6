// Unit testbench of bat_dba with 1G LLIDs: grant lengths against the sizing formulas.
module tb_dba_1g;
  import bat_pkg::*;

  localparam int CYCLE_MAX = 125000;
  localparam int RATE_MAX = 32767;
  localparam longint LEN_MAX = 65535;
  localparam longint FOOT_LIMIT = 2 ** 19 - 1;
  localparam longint REPORT_1G = 84;  // line bytes of a REPORT at 1G
  localparam longint REPORT_1G_FEC = 102;
  localparam int TQ_STEP = 4;  // localTime advance per cycle
  localparam longint ARRIVAL_TQ = 12709;  // GATE_LEAD + 200 + 12509 less GATE_LEAD
  localparam longint PASS_TQ = 3277;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic rst_n;
  cfg_t cfg;
  time_t now;
  logic sweep_busy;
  llid_t sweep_addr;
  logic [LLID_N-1:0] registered;
  logic [LLID_N-1:0] rate_1g;
  logic [LLID_N-1:0] fec;
  logic cfg_wr_valid;
  llid_cfg_wr_t cfg_wr;
  logic rpt_valid;
  report_wr_t rpt;
  logic rpt_ready;
  tq_t horizon;
  logic req_valid;
  grant_req_t req;
  logic req_ready;
  dba_status_t status;
  logic [31:0] passes_count;
  logic [31:0] rpt_drop_count;
  logic overload;

  bat_dba u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_sweep_busy     (sweep_busy),
      .i_sweep_addr     (sweep_addr),
      .i_llid_registered(registered),
      .i_llid_rate_1g   (rate_1g),
      .i_llid_fec       (fec),
      .i_cfg_wr_valid   (cfg_wr_valid),
      .i_cfg_wr         (cfg_wr),
      .i_rpt_valid      (rpt_valid),
      .i_rpt            (rpt),
      .o_rpt_ready      (rpt_ready),
      .i_horizon        (horizon),
      .o_req_valid      (req_valid),
      .o_req            (req),
      .i_req_ready      (req_ready),
      .o_status         (status),
      .o_passes         (passes_count),
      .o_rpt_drop       (rpt_drop_count),
      .o_overload       (overload)
  );

  // RUN STATE
  string test_name;
  int errors;
  int checks;
  logic [63:0] rng_state;
  int ready_pct;

  function automatic int rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state[31:1]);
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // SIZING BY THE SPECIFICATION
  // T(b) = LASER_ON + SYNC_TIME + ceil(2 (D + 4C + 2) / 5), D = ceil((b + 84) / 8), C = ceil(D / 27)
  function automatic longint ceil_div(input longint num, input longint den);
    return (num + den - 1) / den;
  endfunction

  function automatic longint grant_10g(input longint bytes);
    longint blocks;
    longint codewords;
    blocks = ceil_div(bytes + 84, 8);
    codewords = ceil_div(blocks, 27);
    return longint'(cfg.laser_on) + longint'(cfg.sync_time) + ceil_div(
        2 * (blocks + 4 * codewords + 2), 5
    );
  endfunction

  // T1(b) = LASER_ON_1G + SYNC_TIME_1G + ceil((b + R1) / 2)
  function automatic longint grant_1g(input longint bytes, input bit with_fec);
    return longint'(cfg.laser_on_1g) + longint'(cfg.sync_time_1g) +
        ceil_div(bytes + (with_fec ? REPORT_1G_FEC : REPORT_1G), 2);
  endfunction

  function automatic longint og_10g();
    return longint'(cfg.laser_off) + longint'(cfg.guard);
  endfunction

  function automatic longint og_1g();
    return longint'(cfg.laser_off_1g) + longint'(cfg.guard);
  endfunction

  function automatic longint grant_of(input int llid, input longint bytes);
    if (rate_1g[llid]) return grant_1g(bytes, fec[llid]);
    return grant_10g(bytes);
  endfunction

  function automatic longint og_of(input int llid);
    return rate_1g[llid] ? og_1g() : og_10g();
  endfunction

  // K with the horizon the bench drives
  function automatic longint capacity();
    longint h0;
    longint over;
    h0 = longint'(cfg.gate_lead) + ARRIVAL_TQ;
    if (longint'(cfg.rx_reset_lead) + 6 > h0) h0 = longint'(cfg.rx_reset_lead) + 6;
    h0 += PASS_TQ;
    over = longint'(horizon) - h0;
    if (over < 0) over = 0;
    if (over > longint'(cfg.dba_cycle)) return 0;
    return longint'(cfg.dba_cycle) - over;
  endfunction

  // TIME AND SWEEP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now        <= '0;
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
    end else begin
      now.tq <= now.tq + tq_t'(TQ_STEP);
      if (sweep_busy) begin
        sweep_addr <= sweep_addr + 1'b1;
        if (sweep_addr == 8'hFF) sweep_busy <= 1'b0;
      end
    end
  end

  // REQUESTS SEEN
  // Lengths taken in the current pass, by LLID, in the order they came
  longint taken_len[LLID_N][$];
  bit taken_last[LLID_N][$];
  int overload_pulses;

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      if (req.disc) fail("allocator request flagged as discovery");
      if (req.rate_1g) fail("allocator request carries a rate");
      taken_len[req.llid].push_back(longint'(req.len));
      taken_last[req.llid].push_back(req.last);
    end
    if (rst_n && overload) overload_pulses++;
    req_ready <= rnd() % 100 < ready_pct;
  end

  task automatic clear_taken();
    for (int i = 0; i < LLID_N; i++) begin
      taken_len[i].delete();
      taken_last[i].delete();
    end
    overload_pulses = 0;
  endtask

  // STIMULUS
  task automatic start(input cfg_t run_cfg);
    cfg = run_cfg;
    rst_n = 1'b0;
    registered = '0;
    rate_1g = '0;
    fec = '0;
    cfg_wr_valid = 1'b0;
    cfg_wr = '0;
    rpt_valid = 1'b0;
    rpt = '0;
    horizon = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (!sweep_busy);
    // The first pass, at the first cycle after the sweep, sees no configuration
    wait (passes_count == 32'd1);
  endtask

  task automatic add_llid(input int llid, input bit is_1g, input bit with_fec, input int max_rate,
                          input int guar_rate);
    registered[llid] = 1'b1;
    rate_1g[llid] = is_1g;
    fec[llid] = is_1g && with_fec;
    @(negedge clk);
    cfg_wr_valid = 1'b1;
    cfg_wr.llid  = llid_t'(llid);
    cfg_wr.data  = {1'b1, 15'(max_rate), 1'b0, 15'(guar_rate)};
    @(negedge clk);
    cfg_wr_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic report(input int llid, input logic [31:0] bytes);
    @(negedge clk);
    rpt_valid = 1'b1;
    rpt.llid  = llid_t'(llid);
    rpt.bytes = bytes;
    do @(posedge clk); while (!rpt_ready);
    @(negedge clk);
    rpt_valid = 1'b0;
  endtask

  // Runs the next pass whole and leaves its requests in taken_len
  task automatic run_pass();
    int target;
    target = int'(passes_count) + 1;
    clear_taken();
    wait (passes_count == 32'(target));
    repeat (4) @(posedge clk);
  endtask

  // CHECKS
  task automatic expect_grant(input int llid, input longint bytes);
    longint want;
    longint half;
    want = grant_of(llid, bytes);
    checks++;
    if (want <= LEN_MAX) begin
      if (taken_len[llid].size() != 1 || taken_len[llid][0] != want || !taken_last[llid][0])
        fail($sformatf(
             "LLID %0d (%s) of %0d bytes: %0d request(s), first %0d, wanted one of %0d",
             llid,
             rate_1g[llid] ? (fec[llid] ? "1G FEC" : "1G") : "10G",
             bytes,
             taken_len[llid].size(),
             taken_len[llid].size() != 0 ? taken_len[llid][0] : -1,
             want
             ));
    end else begin
      expect_split(llid, want);
    end
  endtask

  // A grant of L past 65,535 goes out as ceil and floor of (L - OG) / 2, OG of its rate
  task automatic expect_split(input int llid, input longint len);
    longint rest;
    rest = len - og_of(llid);
    checks++;
    if (taken_len[llid].size() != 2 || taken_len[llid][0] != ceil_div(
            rest, 2
        ) || taken_len[llid][1] != rest / 2 || taken_last[llid][0] || !taken_last[llid][1])
      fail($sformatf(
           "LLID %0d: split grant of %0d TQ gave %0d request(s) (%0d, %0d), wanted %0d and %0d",
           llid,
           len,
           taken_len[llid].size(),
           taken_len[llid].size() > 0 ? taken_len[llid][0] : -1,
           taken_len[llid].size() > 1 ? taken_len[llid][1] : -1,
           ceil_div(
               rest, 2
           ),
           rest / 2
           ));
  endtask

  task automatic expect_none(input int llid);
    checks++;
    if (taken_len[llid].size() != 0)
      fail($sformatf(
           "LLID %0d: %0d request(s), first %0d, wanted none",
           llid,
           taken_len[llid].size(),
           taken_len[llid][0]
           ));
  endtask

  // CASES
  function automatic cfg_t base_cfg();
    cfg_t c;
    c = '0;
    c.laser_on = 16'd32;
    c.laser_off = 16'd32;
    c.sync_time = 16'd50;
    c.guard = 16'd4;
    c.win_tol = 8'd2;
    c.gate_lead = 16'd625;
    c.rx_reset_lead = 16'd16;
    c.dba_cycle = 17'd62500;
    c.dba_poll = 32'd312500;
    c.onu_timeout = 32'd3_125_000;
    // 1G overheads unlike the 10G ones, so that a rate mix-up shows
    c.laser_on_1g = 16'd40;
    c.sync_time_1g = 16'd54;
    c.laser_off_1g = 16'd48;
    return c;
  endfunction

  // One LLID of the sizing case
  typedef struct {
    int llid;
    bit is_1g;
    bit with_fec;
    longint bytes;  // -1 for no REPORT
  } row_t;

  // Every LLID of both rates gets exactly its T or T1, the first pass with
  // a poll for those without a REPORT and the next pass with REPORTs only.
  task automatic case_sizing();
    row_t rows[$];
    rows = '{
        '{3, 1'b0, 1'b0, 1000},
        '{4, 1'b1, 1'b0, 1000},
        '{5, 1'b1, 1'b1, 1001},
        '{6, 1'b1, 1'b0, -1},
        '{7, 1'b1, 1'b1, -1},
        '{8, 1'b0, 1'b0, -1},
        '{9, 1'b1, 1'b0, 1},
        '{10, 1'b1, 1'b1, 2},
        '{11, 1'b1, 1'b0, 1500 * 7 + 3},
        '{12, 1'b0, 1'b0, 1500 * 7 + 3},
        '{200, 1'b1, 1'b1, 12345}
    };
    start(base_cfg());
    foreach (rows[i]) begin
      add_llid(rows[i].llid, rows[i].is_1g, rows[i].with_fec, RATE_MAX, 1000);
      if (rows[i].bytes >= 0) report(rows[i].llid, 32'(rows[i].bytes));
    end
    run_pass();
    foreach (rows[i]) expect_grant(rows[i].llid, rows[i].bytes < 0 ? 0 : rows[i].bytes);
    run_pass();
    foreach (rows[i]) begin
      if (rows[i].bytes > 0) expect_grant(rows[i].llid, rows[i].bytes);
      else expect_none(rows[i].llid);
    end
  endtask

  // A 1G grant past 65,535 TQ is split with OG1 taken off, not OG
  task automatic case_split();
    cfg_t c;
    c = base_cfg();
    c.dba_cycle = 17'(CYCLE_MAX);
    start(c);
    add_llid(20, 1'b1, 1'b0, RATE_MAX, RATE_MAX);
    report(20, 32'd200000);
    run_pass();
    expect_grant(20, 200000);
    if (grant_1g(200000, 1'b0) <= LEN_MAX) fail("split case does not reach the split");
  endtask

  // Row C1: a 1G LLID at the largest maximum rate wants F1(q) past 2^19.
  // F1 is held at 2^19 - 1, so it still wants more than any share gives and
  // takes all that the 10G LLID beside it leaves.
  task automatic case_clamp();
    cfg_t   c;
    longint foot_10g;
    longint foot_1g;
    c = base_cfg();
    c.dba_cycle = 17'(CYCLE_MAX);
    start(c);
    add_llid(30, 1'b1, 1'b1, RATE_MAX, 1000);
    add_llid(31, 1'b0, 1'b0, RATE_MAX, RATE_MAX);
    report(30, 32'hFFFF_FFFF);
    report(31, 32'd5000);
    run_pass();
    expect_grant(31, 5000);
    foot_10g = grant_10g(5000) + og_10g();
    foot_1g  = capacity() - foot_10g;
    if (grant_1g(longint'(RATE_MAX) * 128, 1'b1) + og_1g() <= FOOT_LIMIT)
      fail("clamp case does not reach the limit");
    expect_split(30, foot_1g - og_1g());
  endtask

  // The first LLID that wants a grant is trimmed to K only when K covers its
  // own rate's REPORT-only footprint F1(0)
  task automatic case_trim(input bit with_fec);
    cfg_t   c;
    longint k;
    c = base_cfg();
    start(c);
    add_llid(40, 1'b1, with_fec, RATE_MAX, RATE_MAX);
    report(40, 32'd1000);
    // K between F1(0) without FEC and F1(0) with it, and above F(0)
    k = grant_1g(0, 1'b0) + og_1g() + 4;
    if (!(k < grant_1g(0, 1'b1) + og_1g() && k > grant_10g(0) + og_10g()))
      fail("trim case capacity is not between the REPORT-only footprints");
    horizon = tq_t'(longint'(c.gate_lead) + ARRIVAL_TQ + PASS_TQ + longint'(c.dba_cycle) - k);
    if (capacity() != k) fail("trim case capacity");
    run_pass();
    if (with_fec) begin
      expect_none(40);
      checks++;
      if (overload_pulses != 1) fail($sformatf("%0d overload pulses, wanted 1", overload_pulses));
    end else begin
      checks++;
      if (taken_len[40].size() != 1 || taken_len[40][0] != k - og_1g())
        fail($sformatf(
             "trimmed 1G grant: %0d request(s), first %0d, wanted %0d",
             taken_len[40].size(),
             taken_len[40].size() != 0 ? taken_len[40][0] : -1,
             k - og_1g()
             ));
    end
  endtask

  // MAIN
  longint cycle;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("tb_dba_1g: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sizing";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    ready_pct = 60 + seed * 13 % 41;
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    req_ready = 1'b0;
    $display("test %s, seed %0d", test_name, seed);

    case (test_name)
      "sizing": case_sizing();
      "split":  case_split();
      "clamp":  case_clamp();
      "trim": begin
        case_trim(1'b0);
        case_trim(1'b1);
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    if (checks == 0) fail("no check ran");
    $display("RESULT: %0d grant checks, %0d passes, %0d errors", checks, passes_count, errors);
    if (errors != 0) $error("test %s: %0d failure(s)", test_name, errors);
    $finish;
  end

endmodule
