// Top-level testbench of bat_olt with the ONU and fiber model.
`timescale 1ns / 1ps

// The bench file list picks the build
`ifndef BAT_DBA_EN
`define BAT_DBA_EN 0
`endif
`ifndef BAT_STATS_EN
`define BAT_STATS_EN 0
`endif
`ifndef BAT_US1G_EN
`define BAT_US1G_EN 0
`endif

module bat_tb;
  import bat_pkg::*;
  import bat_tb_pkg::*;
  import bat_tb_sb_pkg::*;

  // CLOCK, CYCLE COUNT AND RESETS
  logic   clk = 1'b0;
  longint cycle;
  logic   rst_n = 1'b0;
  logic   presetn = 1'b0;
  logic   rst_n_seen;
  longint time_origin;
  logic   tx_on;

  always #6.4 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n_seen <= rst_n;
    if (rst_n && !rst_n_seen) begin
      time_origin <= cycle;
      tx_on <= 1'b1;
    end
  end

  // DUT
  logic [127:0] ds_tdata;
  logic [15:0] ds_tkeep;
  logic ds_tlast;
  logic [9:0] ds_tuser;
  logic ds_tvalid;
  logic ds_tready;
  logic [127:0] us_tdata;
  logic [15:0] us_tkeep;
  logic us_tlast;
  logic [9:0] us_tuser;
  logic us_tvalid;
  logic us_tready;
  logic [131:0] pma_tx_data;
  logic pma_tx_laser_en;
  logic [131:0] pma_rx_data;
  logic pma_rx_sd;
  logic pma_rx_sd_model;  // signal detect of the PMA model
  logic sd_hold = 1'b0;  // bench hold past a 1G burst
  logic pma_rx_reset;
  logic [15:0] pma_rx1g_data;
  logic pma_rx_rate;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  localparam bit DBA_EN = `BAT_DBA_EN;
  localparam bit STATS_EN = `BAT_STATS_EN;
  localparam bit US1G_EN = `BAT_US1G_EN;

  // A netlist has its build fixed and takes no parameters
`ifdef BAT_NETLIST
`define BAT_DUT_PARAMS
`else
`define BAT_DUT_PARAMS #(.DBA_EN(DBA_EN), .STATS_EN(STATS_EN), .US1G_EN(US1G_EN))
`endif

  bat_olt `BAT_DUT_PARAMS dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_presetn        (presetn),
      .i_ds_tdata       (ds_tdata),
      .i_ds_tkeep       (ds_tkeep),
      .i_ds_tlast       (ds_tlast),
      .i_ds_tuser       (ds_tuser),
      .i_ds_tvalid      (ds_tvalid),
      .o_ds_tready      (ds_tready),
      .o_us_tdata       (us_tdata),
      .o_us_tkeep       (us_tkeep),
      .o_us_tlast       (us_tlast),
      .o_us_tuser       (us_tuser),
      .o_us_tvalid      (us_tvalid),
      .i_us_tready      (us_tready),
      .o_pma_tx_data    (pma_tx_data),
      .o_pma_tx_laser_en(pma_tx_laser_en),
      .i_pma_rx_data    (pma_rx_data),
      .i_pma_rx_sd      (pma_rx_sd),
      .o_pma_rx_reset   (pma_rx_reset),
      .i_pma_rx1g_data  (pma_rx1g_data),
      .o_pma_rx_rate    (pma_rx_rate),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (pprot),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_irq            (irq)
  );

  // AGENTS
  bat_tb_apb apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  bat_tb_axis_src src (
      .i_clk   (clk),
      .i_cycle (cycle),
      .o_tdata (ds_tdata),
      .o_tkeep (ds_tkeep),
      .o_tlast (ds_tlast),
      .o_tuser (ds_tuser),
      .o_tvalid(ds_tvalid),
      .i_tready(ds_tready)
  );

  bat_tb_axis_sink sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cycle (cycle),
      .i_tdata (us_tdata),
      .i_tkeep (us_tkeep),
      .i_tlast (us_tlast),
      .i_tuser (us_tuser),
      .i_tvalid(us_tvalid),
      .o_tready(us_tready)
  );

  assign pma_rx_sd = pma_rx_sd_model | sd_hold;

  bat_tb_pma pma (
      .i_clk        (clk),
      .i_cycle      (cycle),
      .i_time_origin(time_origin),
      .i_tx_on      (tx_on),
      .i_tx_data    (pma_tx_data),
      .i_tx_laser_en(pma_tx_laser_en),
      .o_rx_data    (pma_rx_data),
      .o_rx_sd      (pma_rx_sd_model),
      .i_rx_reset   (pma_rx_reset),
      .o_rx1g_data  (pma_rx1g_data),
      .i_rx_rate    (pma_rx_rate)
  );


  // TEST STATE
  longint unsigned seed = 1;
  string  test_name = "ds_bcast";
  string  data_dir = ".";
  longint max_cycles = 2_000_000;
  rng_c   rng;
  int     failures;
  int     sync_losses_allowed;  // one for each datapath reset in mid-traffic

  // Timing configuration the tests run with
  int     cfg_laser_on = 32;
  int     cfg_laser_off = 32;
  int     cfg_sync_time = 50;
  int     cfg_guard = 4;
  int     cfg_onu_timeout = 3_125_000;
  int     cfg_disc_period = 1_000_000;
  int     cfg_disc_len = 200;
  int     cfg_laser_on_1g = 32;
  int     cfg_laser_off_1g = 32;
  int     cfg_sync_time_1g = 54;
  int     cfg_disc_rate = DISC_RATE_10G;
  bit     cfg_fec_1g;

  // Rate of each LLID as the model registered it, for host grant sizing
  bit     llid_1g[256];
  bit     llid_fec[256];

  // Host polling of registered LLIDs
  bit     poll_llid[256];
  bit     poll_on;
  int     poll_interval = 1500;  // cycles between rounds
  int     poll_max_tq = 4000;
  int     poll_grants;
  bit     poll_busy;
  longint poll_issued[256];  // cycle of the last host grant per LLID

  function void check(bit condition, string text);
    if (!condition) begin
      failures++;
      $error("%s", text);
    end
  endfunction

  // WATCHDOG
  // A +max_cycles plusarg overrides the limit that a test sets
  function void set_limit(longint cycles);
    longint forced;
    max_cycles = $value$plusargs("max_cycles=%d", forced) ? forced : cycles;
  endfunction

  initial begin
    wait (cycle >= max_cycles);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, max_cycles);
  end

  // RESET AND CONFIGURATION

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_sweep();
    logic [31:0] status;
    int polls;
    do begin
      apb.read(A_STATUS, status);
      polls++;
    end while (status[STATUS_SWEEP_BUSY] && polls < 400);
    check(!status[STATUS_SWEEP_BUSY], "STATUS.SWEEP_BUSY still set 400 reads after reset");
  endtask

  // The first client frame after a reset is discarded up to its TLAST, because
  // the MAC cannot tell a fresh client from one cut by the reset. A short frame
  // that nobody expects goes first, broadcast unless reset_discard_link names
  // a link for it.
  int reset_discard_link = -1;

  task automatic reset_all();
    int taken;
    rst_n <= 1'b0;
    presetn <= 1'b0;
    mib.clear();
    pma.links_reset();
    wait_cycles(8);
    rst_n <= 1'b1;
    presetn <= 1'b1;
    @(posedge clk);
    wait_sweep();
    taken = src.accepted;
    if (reset_discard_link < 0) begin
      src.send(bm_dpi_frame_new(60, 64'h0), 0, 1'b1, 1'b0, -1, 1'b0);
    end else begin
      mib.discard_next = 1'b1;
      src.send(bm_dpi_frame_new(60, 64'h0), reset_discard_link, 1'b0, 1'b0, -1, 1'b0);
    end
    wait (src.accepted > taken);
    wait_cycles(20);
  endtask

  task automatic configure_timing();
    apb.write(A_LASER_ON, cfg_laser_on);
    apb.write(A_LASER_OFF, cfg_laser_off);
    apb.write(A_SYNC_TIME, cfg_sync_time);
    apb.write(A_GUARD, cfg_guard);
    apb.write(A_DISC_PERIOD, cfg_disc_period);
    apb.write(A_DISC_LEN, cfg_disc_len);
    apb.write(A_ONU_TIMEOUT, cfg_onu_timeout);
    apb.write(A_LASER_ON_1G, cfg_laser_on_1g);
    apb.write(A_LASER_OFF_1G, cfg_laser_off_1g);
    apb.write(A_SYNC_TIME_1G, cfg_sync_time_1g);
    pma.olt_laser_on_1g = cfg_laser_on_1g;
    pma.olt_sync_time_1g = cfg_sync_time_1g;
  endtask

  // CTRL with discovery on or off and the 1G fields of the configuration
  function automatic logic [31:0] ctrl_value(bit disc_en);
    return {28'h0, cfg_fec_1g, 2'(cfg_disc_rate), disc_en};
  endfunction

  // Host grant length for b queued bytes of an LLID, at its own rate
  function automatic int host_grant_tq(int llid, int bytes);
    if (!llid_1g[llid]) return bm_dpi_report_grant_tq(bytes, cfg_laser_on, cfg_sync_time);
    return cfg_laser_on_1g + cfg_sync_time_1g + (bytes + (llid_fec[llid] ? R1_FEC : R1_PLAIN) + 1) / 2;
  endfunction

  task automatic read_counters(output counters_t counts);
    logic [31:0] value;
    for (int n = 0; n < COUNTERS; n++) begin
      apb.read(A_COUNT + 16'(4 * n), value);
      counts[n] = value;
    end
  endtask

  task automatic print_counters(string label, counters_t counts);
    string names[COUNTERS] = '{
        "DS_UNREG_DROP", "DS_OVERSIZE", "DS_CLIENT_ERR", "DS_UNDERRUN", "DS_RESET_DISCARD", "DS_FRAME",
        "DS_GATE_SENT", "DS_GATE_CANCEL", "DS_REG_SENT", "FEC_BUF_FATAL", "BURST_OK", "BURST_MISSED",
        "BURST_UNEXPECTED", "BURST_CUT", "BURST_DEREG", "COLLISION", "FEC_CW_OK", "FEC_CW_CORR",
        "FEC_CW_FAIL", "US_FRAME", "US_CRC8_DROP", "US_LLID_DROP", "US_FCS_DROP", "US_CODE_DROP",
        "US_FEC_MARKED", "US_OVERFLOW_DROP", "US_MPCP", "US_MPCP_DROP", "REG_DONE", "DEREG", "DENY",
        "HGRANT_OVERFLOW"};
    string line = {label, ":"};
    for (int n = 0; n < COUNTERS; n++) if (counts[n] != 0) line = {line, $sformatf(" %s=%0d", names[n], counts[n])};
    $display("%s", line);
  endtask

  // Waits for the model's downstream receiver to drain and the line to go quiet
  task automatic drain(int limit_cycles);
    int waited = 0;
    while ((!src.idle() || sb.ds_outstanding() > 0) && waited < limit_cycles) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(200);
  endtask

  // LOCAL TIME

  // localTime in TQ of the current cycle, as the testbench counts it
  function automatic int unsigned local_tq();
    longint fifths;
    fifths = (cycle - time_origin) * 4;
    return 32'(fifths / 5);
  endfunction

  time_t preset_value;  // a force takes no automatic variable

  // Backdoor into bat_time. The wrap and long-idle tests cannot run the
  // billions of cycles that localTime takes to get there, so localTime is
  // forced forward. It moves in steps of at most 2^30 TQ, 16 cycles apart, so
  // that logic which follows localTime by signed differences sees what a long
  // idle run would show it. Assertions in the design are off around each step,
  // where localTime does not advance by four fifths. The target must be a
  // multiple of 4 TQ, which keeps time_origin on a whole cycle.
  task automatic preset_local_time(int unsigned target);
    int unsigned from, value, forward;
    longint distance;
    int steps;
    check(target % 4 == 0, $sformatf("localTime preset %0d is not a multiple of 4 TQ", target));
    from = local_tq();

    // Forward modulo 2^32, so a target below the present value is reached
    // across the wrap. The difference goes through a 32-bit variable because
    // a cast to longint would widen the operands and give a negative distance.
    forward = target - from;
    distance = longint'(forward);
    steps = int'((distance + (64'd1 << 30) - 1) >> 30);
    for (int i = 1; i <= steps; i++) begin
      value = i == steps ? target : (from + 32'(distance * i / steps)) & ~32'd3;
      preset_value = {value, 3'd0};
      @(negedge clk);
      $assertoff(0, dut);
`ifdef BAT_NETLIST
      $fatal(1, "localTime preset needs the RTL of bat_time");
`else
      force dut.u_time.now_r = preset_value;
      @(negedge clk);
      release dut.u_time.now_r;
`endif
      // The value shows in this cycle and the one before, then advances
      time_origin = cycle - longint'(value) * 5 / 4;
      wait_cycles(3);
      $asserton(0, dut);
      wait_cycles(13);
    end
    $display("localTime preset to %0d in %0d step(s) at cycle %0d", target, steps, cycle);
  endtask

  // RECEIVER RESET PULSES
  bit     rx_reset_log;  // off unless a test reads them
  longint rx_reset_rises[$];  // cycle in which each pulse rose
  int     rx_reset_widths[$];  // its length in cycles, once it fell
  logic   rx_reset_seen;

  always @(posedge clk) begin
    rx_reset_seen <= pma_rx_reset;
    if (rx_reset_log && pma_rx_reset === 1'b1 && rx_reset_seen === 1'b0) rx_reset_rises.push_back(cycle);
    if (rx_reset_log && pma_rx_reset === 1'b0 && rx_reset_seen === 1'b1 && rx_reset_rises.size() > rx_reset_widths.size())
      rx_reset_widths.push_back(int'(cycle - rx_reset_rises[$]));
  end

  // HOST GRANTS

  task automatic host_grant(int link, int length_tq, bit last = 1'b1);
    logic [31:0] status;
    int tries = 0;
    do begin
      apb.read(A_HGRANT_STATUS, status);
      if (status[4:0] >= 12) wait_cycles(50);
      tries++;
    end while (status[4:0] >= 12 && tries < 1000);
    check(status[4:0] < 12, "host grant FIFO never drained");
    apb.write(A_HGRANT, {last, 7'h0, 8'(link), 16'(length_tq)});
    poll_grants++;
  endtask

  // Grants each polled LLID its latest REPORT, at least a REPORT-only grant
  task automatic poll_round();
    logic [31:0] bytes;
    int length;
    for (int llid = 0; llid < 256; llid++) begin
      if (!poll_on) break;
      if (!poll_llid[llid]) continue;
      // One grant in flight per LLID, unless its burst never came
      if (poll_issued[llid] > pma.llid_burst_cycle[llid] && cycle - poll_issued[llid] < 60_000) continue;
      apb.read(A_LLID_REPORT + 16'(4 * llid), bytes);
      length = host_grant_tq(llid, int'(bytes > 32'd100000 ? 32'd100000 : bytes));
      // The cap never cuts below a REPORT-only grant, because a shorter window
      // cannot hold a burst and would only be counted missed
      if (length > poll_max_tq) length = poll_max_tq > host_grant_tq(llid, 0) ? poll_max_tq : host_grant_tq(llid, 0);
      host_grant(llid, length);
      poll_issued[llid] = cycle;
    end
  endtask

  initial begin
    forever begin
      wait (poll_on);
      poll_busy = 1'b1;
      poll_round();
      poll_busy = 1'b0;
      wait_cycles(poll_interval);
    end
  end

  // REGISTRATION

  task automatic registered_bitmap(output bit [255:0] bitmap);
    logic [31:0] word;
    for (int w = 0; w < 8; w++) begin
      apb.read(A_REGISTERED + 16'(4 * w), word);
      bitmap[32*w+:32] = word;
    end
  endtask

  // Waits until every link of the model is registered on both sides
  task automatic wait_registered(int links_per_onu, int limit_cycles, output bit done);
    int waited = 0;
    int registered;
    done = 1'b0;
    while (waited < limit_cycles) begin
      registered = 0;
      for (int k = 0; k < pma.onus; k++)
        for (int l = 0; l < links_per_onu; l++) begin
          int llid = bm_dpi_onu_link_llid(k, l);
          if (bm_dpi_onu_link_state(k, l) == 2) begin
            registered++;
            poll_llid[llid] = 1'b1;
            llid_1g[llid] = bm_dpi_onu_rate_1g(k) != 0;
            llid_fec[llid] = bm_dpi_onu_link_fec(k, l) != 0;
          end
        end
      if (registered == pma.onus * links_per_onu) begin
        done = 1'b1;
        break;
      end
      wait_cycles(1000);
      waited += 1000;
    end
  endtask

  // Checks that the OLT and the model agree on who owns each LLID. A model link
  // may still hold held_llid after the OLT deregistered it, because its
  // deregister REGISTER was lost.
  task automatic check_ownership(int links_per_onu, int held_llid = -1);
    bit [255:0] bitmap;
    int owner[256];
    registered_bitmap(bitmap);
    for (int i = 0; i < 256; i++) owner[i] = -1;
    for (int k = 0; k < pma.onus; k++)
      for (int l = 0; l < links_per_onu; l++) begin
        int llid = bm_dpi_onu_link_llid(k, l);
        if (llid < 0) continue;
        check(owner[llid] < 0, $sformatf("LLID %0d owned by two links of the model", llid));
        owner[llid] = 2 * k + l;
        if (bm_dpi_onu_link_state(k, l) == 2 && llid != held_llid)
          check(bitmap[llid], $sformatf("ONU %0d link %0d holds LLID %0d, which the OLT has not registered", k, l, llid));
      end
    for (int llid = 0; llid < 256; llid++)
      if (bitmap[llid]) check(owner[llid] >= 0, $sformatf("LLID %0d is REGISTERED with no ONU holding it", llid));
  endtask

  // Compares the RTT registers with the fiber; returns the worst error in TQ
  real    rtt_mean_error;

  task automatic check_rtt(int links_per_onu, output real worst);
    logic [31:0] rtt;
    real error, total;
    int count;
    worst = 0.0;
    total = 0.0;
    count = 0;
    for (int k = 0; k < pma.onus; k++)
      for (int l = 0; l < links_per_onu; l++) begin
        int llid = bm_dpi_onu_link_llid(k, l);
        if (llid < 0) continue;
        apb.read(A_RTT + 16'(4 * llid), rtt);
        error = real'(rtt[15:0]) - LDS_TQ - pma.fiber_rtt_tq(k);
        total += error;
        count++;
        if ((error < 0.0 ? -error : error) > (worst < 0.0 ? -worst : worst)) worst = error;
        check(error < 1.0 && error > -1.0,
              $sformatf("ONU %0d LLID %0d: RTT %0d TQ, fiber round trip %0.2f TQ plus Lds", k, llid, rtt[15:0],
                        pma.fiber_rtt_tq(k)));
      end
    rtt_mean_error = count ? total / count : 0.0;
  endtask

  // A TQ difference brought into -2^31 .. 2^31
  function automatic real wrap_tq(real difference);
    return difference - 4294967296.0 * $floor((difference + 2147483648.0) / 4294967296.0);
  endfunction

  // Each ONU's clock against localTime less Lds and its own fiber delay. With
  // absolute set, each must be within the timestamp rounding of it; otherwise
  // the ONUs must agree with each other within twice that rounding.
  task automatic check_onu_clocks(bit absolute, output real worst, output real spread);
    int tq, bits;
    longint now;
    real onu_time, olt_time, error, low, high;
    worst = 0.0;
    low = 1.0e9;
    high = -1.0e9;
    now = cycle * CYCLE_LINE_BITS;
    for (int k = 0; k < pma.onus; k++) begin
      if (!bm_dpi_onu_clock(k, now, tq, bits)) continue;
      olt_time = real'(now - time_origin * CYCLE_LINE_BITS) / TQ_LINE_BITS;
      onu_time = real'(longint'({32'd0, tq})) + real'(bits) / TQ_LINE_BITS;
      error = wrap_tq(olt_time - onu_time - LDS_TQ - real'(pma.ds_delay[k]) / TQ_LINE_BITS);
      if ((error < 0.0 ? -error : error) > (worst < 0.0 ? -worst : worst)) worst = error;
      if (error < low) low = error;
      if (error > high) high = error;
      if (absolute)
        check(error < 0.41 && error > -0.41,
              $sformatf("ONU %0d clock is %0.2f TQ off localTime less Lds and its fiber", k, error));
    end
    spread = high - low;
    check(spread < 0.81, $sformatf("ONU clocks less their fiber delays spread over %0.2f TQ", spread));
  endtask

  // Waits until the model and the OLT both hold every link registered. The
  // model counts a link registered when its REGISTER_ACK burst starts, which
  // with the largest 1G overheads is about 41,000 cycles before its /S/.
  task automatic wait_both_registered(int links_per_onu, int limit_cycles, output bit done);
    bit [255:0] bitmap;
    int missing;
    int waited = 0;
    wait_registered(links_per_onu, limit_cycles, done);
    if (!done) return;
    do begin
      registered_bitmap(bitmap);
      missing = 0;
      for (int k = 0; k < pma.onus; k++)
        for (int l = 0; l < links_per_onu; l++) begin
          int llid = bm_dpi_onu_link_llid(k, l);
          if (llid < 0 || !bitmap[llid]) missing++;
        end
      if (missing) begin
        wait_cycles(1000);
        waited += 1000;
      end
    end while (missing && waited < 40_000 + 3 * (cfg_laser_on_1g + cfg_sync_time_1g));
    done = missing == 0;
  endtask

  // Brings up ONUs at the given distances and registers them
  task automatic bring_up(int count, int links, int min_m, int max_m, int permille, int limit_cycles,
                          output bit done);
    for (int k = 0; k < count; k++) begin
      int distance = count == 1 ? min_m : min_m + (max_m - min_m) * k / (count - 1);
      void'(pma.add_onu(distance, links, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, permille));
    end
    apb.write(A_CTRL, 32'h1);
    wait_both_registered(links, limit_cycles, done);
    check(done, $sformatf("%0d link(s) of %0d ONUs not registered after %0d cycles", links, count, limit_cycles));
  endtask

  // Brings up 1G ONUs at the given distances and registers them in 1G
  // discovery windows
  task automatic bring_up_1g(int count, int links, int min_m, int max_m, int permille, int limit_cycles,
                             output bit done, input bit fec_capable = 1'b0);
    for (int k = 0; k < count; k++) begin
      int distance = count == 1 ? min_m : min_m + (max_m - min_m) * k / (count - 1);
      void'(pma.add_onu_1g(distance, links, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout,
                           permille, fec_capable));
    end
    cfg_disc_rate = DISC_RATE_1G;
    apb.write(A_CTRL, ctrl_value(1'b1));
    wait_both_registered(links, limit_cycles, done);
    check(done, $sformatf("%0d link(s) of %0d 1G ONUs not registered after %0d cycles", links, count, limit_cycles));
  endtask

  // 10G ONUs first, then 1G ONUs, spread over the distances in turn, with
  // discovery windows of both rates
  task automatic bring_up_mixed(int count_10g, int count_1g, int links, int min_m, int max_m, int permille,
                                int limit_cycles, output bit done);
    int total = count_10g + count_1g;
    for (int k = 0; k < total; k++) begin
      int distance = total == 1 ? min_m : min_m + (max_m - min_m) * k / (total - 1);
      if (k < count_10g)
        void'(pma.add_onu(distance, links, cfg_laser_on, cfg_laser_off, cfg_sync_time, cfg_onu_timeout, permille));
      else
        void'(pma.add_onu_1g(distance, links, cfg_laser_on_1g, cfg_laser_off_1g, cfg_sync_time_1g, cfg_onu_timeout,
                             permille));
    end
    cfg_disc_rate = count_1g == 0 ? DISC_RATE_10G : count_10g == 0 ? DISC_RATE_1G : DISC_RATE_BOTH;
    apb.write(A_CTRL, ctrl_value(1'b1));
    wait_both_registered(links, limit_cycles, done);
    check(done, $sformatf("%0d link(s) of %0d 10G and %0d 1G ONUs not registered after %0d cycles", links, count_10g,
                          count_1g, limit_cycles));
  endtask

  `include "bat_tb_tests_1g_ctrl.svh"
  `include "bat_tb_tests_dba.svh"
  `include "bat_tb_tests_stats.svh"
  `include "bat_tb_tests_window.svh"
  `include "bat_tb_tests.svh"
  `include "bat_tb_tests_1g.svh"
  `include "bat_tb_tests_codes.svh"
  `include "bat_tb_tests_disc_en.svh"
  `include "bat_tb_tests_disc.svh"
  `include "bat_tb_tests_limits.svh"

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("data_dir=%s", data_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    rng = new(seed);
    sb = new();
    mib = new();
    bm_dpi_init(longint'(seed));
    src.seed(rng.next());
    sink.seed(rng.next());
    pma.rng = new(rng.next());
    $display("test %s, seed %0d", test_name, seed);

    run_test(test_name);

    if (apb.max_wait > HOST_WAIT_MAX) begin
      failures++;
      $error("PREADY stayed low %0d cycles, more than %0d", apb.max_wait, HOST_WAIT_MAX);
    end
    if (apb.max_wait_after_cut > HOST_WAIT_MAX) begin
      failures++;
      $error("PREADY stayed low %0d cycles after a cut access, more than %0d", apb.max_wait_after_cut,
             HOST_WAIT_MAX);
    end
    $display("RESULT: %s apb_max_wait_cycles=%0d cycles=%0d", test_name, apb.max_wait, cycle);
    if (apb.max_wait_after_cut > 0)
      $display("RESULT: %s apb_max_wait_after_cut_cycles=%0d", test_name, apb.max_wait_after_cut);
    failures += sb.ds_failures + sb.us_failures + pma.mpcp_errors + pma.overlaps + sink.protocol_errors;
    if (failures) $error("test %s: %0d failure(s)", test_name, failures);
    else $display("test %s passed", test_name);
    $finish;
  end

  // ASSERTIONS

  // PREADY wait bound, which holds for the first access after an i_presetn
  // that cut a RAM window access short as well
  logic apb_window;

  assign apb_window = paddr >= A_LLID_CFG;

  a_window_wait :
  assert property (@(posedge clk) disable iff (!presetn)
      psel && !penable && apb_window |=> ##[0:HOST_WAIT_MAX] pready)
  else $error("RAM window access to 0x%04h not complete within %0d wait states", paddr, HOST_WAIT_MAX);

  a_flop_wait :
  assert property (@(posedge clk) disable iff (!presetn) psel && !penable && !apb_window |=> pready)
  else $error("register access to 0x%04h took a wait state", paddr);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!presetn) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

endmodule
