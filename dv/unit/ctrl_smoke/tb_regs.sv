// Smoke test of bat_regs through its APB port, against the software register header.
module tb_regs;
  import bat_pkg::*;

  import "DPI-C" function int hdr_reg_count();
  import "DPI-C" function int hdr_reg_addr(input int i);
  import "DPI-C" function int hdr_reg_reset(input int i);
  import "DPI-C" function int hdr_reg_writable(input int i);
  import "DPI-C" function int hdr_reg_kind(input int i);
  import "DPI-C" function int hdr_addr(input int which);

  localparam int KIND_RO = 0;
  localparam int KIND_RW = 1;
  localparam int KIND_W1C = 2;
  localparam int RPT_LLIDS = 16;
  localparam int REMOTE_LATENCY_MAX = 4;  // cycles from a host window request to its answer
  localparam logic [15:0] A_WIN_TOL = 16'h0040;
  localparam logic [15:0] A_RX_RESET_LEAD = 16'h005C;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic presetn;
  logic sweep_busy;
  llid_t sweep_addr;
  time_t now;
  longint cycle;
  int errors;

  logic [63:0] rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR tb_regs: %s (cycle %0d)", msg, cycle);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      now        <= '0;
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
    end else begin
      now.tq <= now.tq + 1;
      if (sweep_busy) begin
        sweep_addr <= sweep_addr + 1'b1;
        if (sweep_addr == 8'hFF) sweep_busy <= 1'b0;
      end
    end
  end

  // DUT
  logic psel, penable, pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready, pslverr, irq;
  cfg_t cfg;
  evt_vec_t evt_in, evt_out;
  logic fatal, disc_hold;
  logic [LLID_N-1:0] registered, active;
  llid_t last_reg, last_dereg;
  logic hgrant_valid, hgrant_ready;
  logic sched_busy, place_hold;
  grant_req_t hgrant;
  logic hdereg_valid, hdereg_ready;
  llid_t hdereg_llid;
  logic rpt_valid, rpt_ready;
  report_wr_t rpt;
  logic disc_host_valid, disc_host_ack, grant_host_valid, grant_host_ack;
  host_req_t disc_host, grant_host;
  logic [31:0] disc_host_rdata, grant_host_rdata;
  logic cnt_clear;
  logic [EV_N-1:0][31:0] counts;
  logic [31:0] sym_count;
  logic stats_cmd_valid;
  stats_cmd_t stats_cmd;
  logic stats_host_valid;
  stats_host_t stats_host;

  logic cfg_wr_valid;
  llid_cfg_wr_t cfg_wr;
  dba_status_t dba_status;
  logic [31:0] dba_passes;
  logic [31:0] dba_rpt_drop;
  logic dba_overload;

  // The APB master reaches this register file, or the one with the
  // statistics unit while to_stats is set.
  logic to_stats;
  logic pready_main, pslverr_main;
  logic [31:0] prdata_main;
  logic pready_stats, pslverr_stats;
  logic [31:0] prdata_stats;

  assign pready  = to_stats ? pready_stats : pready_main;
  assign pslverr = to_stats ? pslverr_stats : pslverr_main;
  assign prdata  = to_stats ? prdata_stats : prdata_main;

  bat_regs u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_presetn         (presetn),
      .i_psel            (psel && !to_stats),
      .i_penable         (penable && !to_stats),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_prdata          (prdata_main),
      .o_pready          (pready_main),
      .o_pslverr         (pslverr_main),
      .o_irq             (irq),
      .o_cfg             (cfg),
      .i_now             (now),
      .i_sweep_busy      (sweep_busy),
      .i_sweep_addr      (sweep_addr),
      .i_evt             (evt_in),
      .i_fatal           (fatal),
      .i_disc_hold       (disc_hold),
      .i_llid_registered (registered),
      .i_llid_active     (active),
      .i_last_reg        (last_reg),
      .i_last_dereg      (last_dereg),
      .i_sched_busy      (sched_busy),
      .o_place_hold      (place_hold),
      .o_hgrant_valid    (hgrant_valid),
      .o_hgrant          (hgrant),
      .i_hgrant_ready    (hgrant_ready),
      .o_hdereg_valid    (hdereg_valid),
      .o_hdereg_llid     (hdereg_llid),
      .i_hdereg_ready    (hdereg_ready),
      .i_rpt_valid       (rpt_valid),
      .i_rpt             (rpt),
      .o_rpt_ready       (rpt_ready),
      .o_disc_host_valid (disc_host_valid),
      .o_disc_host       (disc_host),
      .i_disc_host_ack   (disc_host_ack),
      .i_disc_host_rdata (disc_host_rdata),
      .o_grant_host_valid(grant_host_valid),
      .o_grant_host      (grant_host),
      .i_grant_host_ack  (grant_host_ack),
      .i_grant_host_rdata(grant_host_rdata),
      .o_cfg_wr_valid    (cfg_wr_valid),
      .o_cfg_wr          (cfg_wr),
      .i_dba_status      (dba_status),
      .i_dba_passes      (dba_passes),
      .i_dba_rpt_drop    (dba_rpt_drop),
      .i_dba_overload    (dba_overload),
      .o_cnt_clear       (cnt_clear),
      .i_counts          (counts),
      .i_sym_count       (sym_count),
      .o_stats_cmd_valid (stats_cmd_valid),
      .o_stats_cmd       (stats_cmd),
      .i_stats_status    ('0),
      .i_stats_snap      ('0),
      .o_stats_host_valid(stats_host_valid),
      .o_stats_host      (stats_host),
      .i_stats_host_ack  (1'b0),
      .i_stats_host_rdata('0),
      .o_evt             (evt_out)
  );

  // WITH THE STATISTICS UNIT
  // A second register file drives a real bat_stats, whose GRANTS counter
  // answers a MIB read in the most cycles the unit takes.
  logic presetn_stats;
  cfg_t cfg_stats;
  logic irq_stats;
  evt_vec_t evt_stats;
  logic stats_hgrant_valid;
  grant_req_t stats_hgrant;
  logic stats_hdereg_valid;
  llid_t stats_hdereg_llid;
  logic stats_rpt_ready;
  logic stats_disc_valid;
  host_req_t stats_disc_req;
  logic stats_grant_valid;
  host_req_t stats_grant_req;
  logic stats_cfg_wr_valid;
  llid_cfg_wr_t stats_cfg_wr;
  logic stats_cnt_clear;
  logic unit_cmd_valid;
  stats_cmd_t unit_cmd;
  stats_status_t unit_status;
  logic [MIB_N-1:0][31:0] unit_snap;
  logic unit_host_valid;
  stats_host_t unit_host;
  logic unit_host_ack;
  logic [31:0] unit_host_rdata;
  logic [EV_N-1:0][31:0] unit_counts;
  logic [31:0] unit_sym_count;
  link_evt_t unit_grant_link;

  bat_regs #(
      .STATS_EN(1'b1)
  ) u_dut_stats (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_presetn         (presetn_stats),
      .i_psel            (psel && to_stats),
      .i_penable         (penable && to_stats),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_prdata          (prdata_stats),
      .o_pready          (pready_stats),
      .o_pslverr         (pslverr_stats),
      .o_irq             (irq_stats),
      .o_cfg             (cfg_stats),
      .i_now             (now),
      .i_sweep_busy      (sweep_busy),
      .i_sweep_addr      (sweep_addr),
      .i_evt             ('0),
      .i_fatal           (1'b0),
      .i_disc_hold       (1'b0),
      .i_llid_registered ('0),
      .i_llid_active     ('0),
      .i_last_reg        ('0),
      .i_last_dereg      ('0),
      .i_sched_busy      (1'b0),
      .o_place_hold      (),
      .o_hgrant_valid    (stats_hgrant_valid),
      .o_hgrant          (stats_hgrant),
      .i_hgrant_ready    (1'b1),
      .o_hdereg_valid    (stats_hdereg_valid),
      .o_hdereg_llid     (stats_hdereg_llid),
      .i_hdereg_ready    (1'b1),
      .i_rpt_valid       (1'b0),
      .i_rpt             ('0),
      .o_rpt_ready       (stats_rpt_ready),
      .o_disc_host_valid (stats_disc_valid),
      .o_disc_host       (stats_disc_req),
      .i_disc_host_ack   (1'b0),
      .i_disc_host_rdata ('0),
      .o_grant_host_valid(stats_grant_valid),
      .o_grant_host      (stats_grant_req),
      .i_grant_host_ack  (1'b0),
      .i_grant_host_rdata('0),
      .o_cfg_wr_valid    (stats_cfg_wr_valid),
      .o_cfg_wr          (stats_cfg_wr),
      .i_dba_status      ('0),
      .i_dba_passes      ('0),
      .i_dba_rpt_drop    ('0),
      .i_dba_overload    (1'b0),
      .o_cnt_clear       (stats_cnt_clear),
      .i_counts          (unit_counts),
      .i_sym_count       (unit_sym_count),
      .o_stats_cmd_valid (unit_cmd_valid),
      .o_stats_cmd       (unit_cmd),
      .i_stats_status    (unit_status),
      .i_stats_snap      (unit_snap),
      .o_stats_host_valid(unit_host_valid),
      .o_stats_host      (unit_host),
      .i_stats_host_ack  (unit_host_ack),
      .i_stats_host_rdata(unit_host_rdata),
      .o_evt             (evt_stats)
  );

  bat_stats u_stats (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_sweep_busy(sweep_busy),
      .i_sweep_addr(sweep_addr),
      .i_evt       ('0),
      .i_code_count('0),
      .i_sym_corr  ('0),
      .i_cnt_clear (stats_cnt_clear),
      .o_counts    (unit_counts),
      .o_sym_count (unit_sym_count),
      .i_ds_link   ('0),
      .i_us_link   ('0),
      .i_sync_link ('0),
      .i_grant_link(unit_grant_link),
      .i_cmd_valid (unit_cmd_valid),
      .i_cmd       (unit_cmd),
      .o_status    (unit_status),
      .o_snap      (unit_snap),
      .i_host_valid(unit_host_valid),
      .i_host      (unit_host),
      .o_host_ack  (unit_host_ack),
      .o_host_rdata(unit_host_rdata)
  );

  // Cycles from each request to its answer, a request that follows an
  // answer at once included, and the commands that reach the unit
  int unit_age;
  int unit_age_max;
  int unit_cmds;

  always @(posedge clk) begin
    if (!rst_n || !unit_host_valid || unit_host_ack) unit_age <= 0;
    else unit_age <= unit_age + 1;
    if (rst_n && unit_host_ack && unit_age > unit_age_max) unit_age_max = unit_age;
    if (rst_n && unit_cmd_valid) unit_cmds++;
  end

  // REMOTE UNITS
  // Table contents as the stand-in units give them
  function automatic logic [31:0] remote_value(input bit grant_unit, input host_req_t r);
    if (grant_unit) return (r.sel == 2'd0) ? {16'd0, 8'hA5, r.llid} : '0;
    return {6'h2B, r.sel, r.llid, ~r.llid, 6'h15, r.sel};
  endfunction

  int disc_latency;
  int grant_latency;
  int disc_requests;
  int grant_requests;
  int disc_faults;
  int grant_faults;

  tb_host_unit #(
      .GRANT_UNIT(1'b0)
  ) u_disc_unit (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_latency (disc_latency),
      .i_valid   (disc_host_valid),
      .i_req     (disc_host),
      .o_ack     (disc_host_ack),
      .o_rdata   (disc_host_rdata),
      .o_requests(disc_requests),
      .o_faults  (disc_faults)
  );

  tb_host_unit #(
      .GRANT_UNIT(1'b1)
  ) u_grant_unit (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_latency (grant_latency),
      .i_valid   (grant_host_valid),
      .i_req     (grant_host),
      .o_ack     (grant_host_ack),
      .o_rdata   (grant_host_rdata),
      .o_requests(grant_requests),
      .o_faults  (grant_faults)
  );

  // REPORTS
  // Latest REPORT per LLID, with the values before it and the cycle each was taken
  logic [31:0] rpt_model[RPT_LLIDS];
  logic [31:0] rpt_hist_value[RPT_LLIDS][$];
  longint rpt_hist_cycle[RPT_LLIDS][$];
  int rpt_pct;
  int reports_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      rpt_valid <= 1'b0;
      for (int i = 0; i < RPT_LLIDS; i++) begin
        rpt_model[i] = '0;
        rpt_hist_value[i].delete();
        rpt_hist_cycle[i].delete();
      end
    end else begin
      if (rpt_valid && rpt_ready) begin
        rpt_hist_value[rpt.llid].push_back(rpt_model[rpt.llid]);
        rpt_hist_cycle[rpt.llid].push_back(cycle);
        if (rpt_hist_value[rpt.llid].size() > 8) begin
          void'(rpt_hist_value[rpt.llid].pop_front());
          void'(rpt_hist_cycle[rpt.llid].pop_front());
        end
        rpt_model[rpt.llid] = rpt.bytes;
        reports_taken++;
      end
      if (!sweep_busy && !rpt_ready) fail("REPORT refused outside the sweep");
      if (!(rpt_valid && !rpt_ready)) begin
        rpt_valid <= !sweep_busy && rnd() % 100 < rpt_pct;
        rpt.llid  <= llid_t'(rnd() % RPT_LLIDS);
        rpt.bytes <= rnd();
      end
    end
  end

  // HOST GRANT AND DEREGISTRATION CONSUMERS
  grant_req_t hgrant_expect[$];
  llid_t dereg_seen[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      hgrant_expect.delete();
    end else begin
      if (hgrant_valid && hgrant_ready) begin
        if (hgrant_expect.size() == 0) fail("host grant with none written");
        else if (hgrant != hgrant_expect.pop_front()) fail("host grant differs from the write");
      end
      if (hdereg_valid && hdereg_ready) dereg_seen.push_back(hdereg_llid);
    end
  end

  // LLID_CFG WRITES TO THE ALLOCATOR
  // Every LLID_CFG write that completes without error is passed on once
  llid_cfg_wr_t cfg_wr_expect[$];
  int cfg_wr_pulses;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_wr_expect.delete();
    end else if (cfg_wr_valid) begin
      cfg_wr_pulses++;
      if (cfg_wr_expect.size() == 0) fail("LLID_CFG write pulse with no write");
      else if (cfg_wr != cfg_wr_expect.pop_front()) fail("LLID_CFG write pulse differs from the write");
    end
  end

  // COUNTER CLEAR MONITOR
  int clear_pulses;

  always @(posedge clk) begin
    if (rst_n && cnt_clear) clear_pulses++;
  end

  // APB MASTER
  logic [31:0] rd;
  bit err;
  int waits;

  // Test code drives inputs one time unit after an edge and samples DUT
  // outputs at the edge, so drives and samples never race the DUT.
  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                     output int wait_cycles);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    pprot   = 3'(rnd());
    tick();
    penable = 1'b1;
    wait_cycles = 0;
    rdata = 'x;
    slverr = 1'b0;
    forever begin
      @(posedge clk);
      if (pready) begin
        rdata  = prdata;
        slverr = pslverr;
        break;
      end
      wait_cycles++;
      if (wait_cycles > 40) begin
        fail($sformatf("PREADY never came for 0x%04h", addr));
        break;
      end
    end
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expect_value,
                          input bit expect_err = 1'b0, input int max_waits = 0);
    apb(1'b0, addr, '0, '0, rd, err, waits);
    if (err != expect_err)
      fail($sformatf("read 0x%04h PSLVERR %0b, expected %0b", addr, err, expect_err));
    if (rd !== expect_value)
      fail($sformatf("read 0x%04h gave 0x%08h, expected 0x%08h", addr, rd, expect_value));
    if (waits > max_waits) fail($sformatf("read 0x%04h took %0d wait states", addr, waits));
  endtask

  task automatic wr_check(input logic [15:0] addr, input logic [31:0] value,
                          input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0,
                          input int max_waits = 0);
    apb(1'b1, addr, value, strb, rd, err, waits);
    if (err != expect_err)
      fail($sformatf("write 0x%04h PSLVERR %0b, expected %0b", addr, err, expect_err));
    if (waits > max_waits) fail($sformatf("write 0x%04h took %0d wait states", addr, waits));
  endtask

  // REGISTER MODEL
  logic [31:0] reg_model[int];
  logic [31:0] lcfg_model[LLID_N];
  int ram_wait_max;

  function automatic logic [31:0] strobe_merge(input logic [31:0] old, input logic [31:0] value,
                                               input logic [3:0] strb);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old & ~mask) | (value & mask);
  endfunction

  task automatic load_reset_model();
    for (int i = 0; i < hdr_reg_count(); i++) reg_model[hdr_reg_addr(i)] = hdr_reg_reset(i);
  endtask

  // The receiver reset lead in use is the larger of RX_RESET_LEAD and WIN_TOL + 7
  function automatic logic [15:0] lead_in_use();
    int stored;
    int least;
    stored = int'(reg_model[A_RX_RESET_LEAD][15:0]);
    least  = int'(reg_model[A_WIN_TOL][7:0]) + 7;
    return 16'(stored > least ? stored : least);
  endfunction

  task automatic check_cfg();
    cfg_t c;
    c               = '0;
    c.disc_en       = reg_model[32'h0004][0];
    c.olt_mac       = {reg_model[32'h0024][15:0], reg_model[32'h0020]};
    c.laser_on      = reg_model[32'h0030][15:0];
    c.laser_off     = reg_model[32'h0034][15:0];
    c.sync_time     = reg_model[32'h0038][15:0];
    c.guard         = reg_model[32'h003C][15:0];
    c.win_tol       = reg_model[32'h0040][7:0];
    c.bd_tol        = reg_model[32'h0044][3:0];
    c.gate_lead     = reg_model[32'h0048][15:0];
    c.disc_period   = reg_model[32'h004C];
    c.disc_len      = reg_model[32'h0050][15:0];
    c.onu_timeout   = reg_model[32'h0054];
    c.ack_len       = reg_model[32'h0058][15:0];
    c.rx_reset_lead = lead_in_use();
    c.us_seed       = {reg_model[32'h0064][25:0], reg_model[32'h0060]};
    c.dba_cycle     = reg_model[hdr_addr(24)][16:0];
    c.dba_poll      = reg_model[hdr_addr(24)+4];
    // The 1G overheads are never written here and keep their reset values
    c.laser_on_1g   = 16'd32;
    c.laser_off_1g  = 16'd32;
    c.sync_time_1g  = 16'd54;
    if (cfg != c) fail("configuration output differs from the registers");
  endtask

  task automatic check_all_flops();
    for (int i = 0; i < hdr_reg_count(); i++) begin
      if (hdr_reg_addr(i) == hdr_addr(3) + 4) continue;  // HGRANT_STATUS moves with the FIFO
      rd_check(16'(hdr_reg_addr(i)), reg_model[hdr_reg_addr(i)]);
    end
  endtask

  // RESETS
  task automatic datapath_reset(input int cycles);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
    load_reset_model();
    for (int i = 0; i < LLID_N; i++) lcfg_model[i] = '0;
  endtask

  task automatic wait_sweep();
    while (sweep_busy) tick();
  endtask

  // TESTS
  task automatic test_reset_values();
    logic [31:0] status;
    $display("tb_regs: reset values during the sweep");
    check_all_flops();
    status = hdr_addr(17);
    rd_check(16'(hdr_addr(0)), status);
    rd_check(16'(hdr_addr(9)) + 16'd8, '0, 1'b1);
    rd_check(16'(hdr_addr(12)), '0, 1'b1);
    wr_check(16'(hdr_addr(9)), 32'h1234, 4'hF, 1'b1);
    check_cfg();
  endtask

  task automatic test_rw_registers();
    logic [31:0] value;
    logic [31:0] wr_value;
    logic [3:0] strb;
    int idx;
    int addr;
    $display("tb_regs: read/write registers with strobes");
    repeat (300) begin
      idx  = int'(rnd() % hdr_reg_count());
      addr = hdr_reg_addr(idx);
      if (hdr_reg_kind(idx) != KIND_RW) continue;
      value = rnd();
      // Keep some DBA_CYCLE writes inside its range
      if (addr == hdr_addr(24) && rnd() % 2 == 0) value = 32'd15000 + rnd() % 112000;
      wr_value = value;
      strb = 4'(rnd());
      wr_check(16'(addr), value, strb);
      value = strobe_merge(reg_model[addr], value, strb) & hdr_reg_writable(idx);
      if (addr == 32'h0044 && value > hdr_addr(22)) value = hdr_addr(22);
      if (addr == 32'h0038 && value < 32'd5) value = 32'd5;
      // DBA_CYCLE stores the nearer limit of the whole word written
      if (addr == hdr_addr(24)) begin
        value = strobe_merge(reg_model[addr], wr_value, strb);
        if (value < hdr_addr(25)) value = hdr_addr(25);
        if (value > hdr_addr(26)) value = hdr_addr(26);
      end
      reg_model[addr] = value;
      rd_check(16'(addr), value);
      check_cfg();
    end
    check_all_flops();
  endtask

  // A write of WIN_TOL or RX_RESET_LEAD. The lead in use keeps its old value
  // through the access cycle and takes the new one with the edge that
  // completes the write, as every configuration field does.
  task automatic lead_write(input logic [15:0] addr, input logic [31:0] value);
    logic [15:0] lead_before;
    logic [ 7:0] tol_before;
    lead_before = lead_in_use();
    tol_before = reg_model[A_WIN_TOL][7:0];
    reg_model[addr] = value & (addr == A_WIN_TOL ? 32'h0000_00FF : 32'h0000_FFFF);

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = value;
    pstrb   = 4'hF;
    pprot   = 3'(rnd());
    tick();
    penable = 1'b1;
    if (!pready || pslverr) fail($sformatf("write 0x%04h did not complete in its first access cycle", addr));
    if (cfg.rx_reset_lead != lead_before || cfg.win_tol != tol_before)
      fail($sformatf("write 0x%04h moved the configuration before it completed", addr));
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    if (cfg.win_tol != reg_model[A_WIN_TOL][7:0])
      fail($sformatf("WIN_TOL output %0d after the write, expected %0d", cfg.win_tol,
                     reg_model[A_WIN_TOL][7:0]));
    if (cfg.rx_reset_lead != lead_in_use())
      fail($sformatf("lead in use %0d after writing 0x%04h with WIN_TOL %0d and RX_RESET_LEAD %0d, expected %0d",
                     cfg.rx_reset_lead, addr, reg_model[A_WIN_TOL], reg_model[A_RX_RESET_LEAD],
                     lead_in_use()));
    check_cfg();
  endtask

  task automatic test_reset_lead();
    int tols[3] = '{0, 2, 255};
    int leads[5];
    int raised;
    int stored;
    $display("tb_regs: receiver reset lead in use across WIN_TOL + 7");
    raised = 0;
    stored = 0;
    foreach (tols[t]) begin
      leads = '{tols[t] + 6, tols[t] + 7, tols[t] + 8, 0, 65535};
      foreach (leads[l]) begin
        // WIN_TOL first
        lead_write(A_WIN_TOL, 32'(tols[t]));
        lead_write(A_RX_RESET_LEAD, 32'(leads[l]));
        rd_check(A_RX_RESET_LEAD, 32'(leads[l]));
        rd_check(A_WIN_TOL, 32'(tols[t]));
        if (lead_in_use() == 16'(leads[l])) stored++;
        else raised++;

        // RX_RESET_LEAD first, from each other WIN_TOL
        foreach (tols[f]) begin
          if (f == t) continue;
          lead_write(A_WIN_TOL, 32'(tols[f]));
          lead_write(A_RX_RESET_LEAD, 32'(leads[l]));
          lead_write(A_WIN_TOL, 32'(tols[t]));
          rd_check(A_RX_RESET_LEAD, 32'(leads[l]));
          rd_check(A_WIN_TOL, 32'(tols[t]));
        end
      end
    end
    $display("tb_regs: lead in use %0d times the stored value, %0d times WIN_TOL + 7", stored, raised);
    if (stored == 0 || raised == 0) fail("the lead cases did not take both values");
  endtask

  // A write of WIN_TOL or RX_RESET_LEAD with the schedule busy or idle in its
  // setup cycle and in its access cycle, or cut by i_presetn in the access
  // cycle. A raise is refused when the setup cycle finds the schedule busy,
  // and a raise that is taken holds placement in the two cycles after its
  // setup cycle, cut or not.
  int raises_refused;
  int raises_taken;
  int writes_kept;

  task automatic raise_access(input logic [15:0] addr, input logic [31:0] value,
                              input logic [3:0] strb, input bit busy_setup, input bit busy_access,
                              input bit cut);
    logic [31:0] merged;
    logic [15:0] field;
    bit is_raise;
    bit refuse;
    bit hold;
    merged = strobe_merge(reg_model[addr], value, strb);
    field = addr == A_WIN_TOL ? {8'd0, merged[7:0]} : merged[15:0];
    is_raise = addr == A_WIN_TOL ? field > 16'(reg_model[A_WIN_TOL][7:0]) : field > lead_in_use();
    refuse = is_raise && busy_setup;
    hold = is_raise && !busy_setup;

    sched_busy = busy_setup;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = value;
    pstrb   = strb;
    pprot   = 3'(rnd());
    if (place_hold) fail("placement hold before the setup cycle");
    tick();
    sched_busy = busy_access;
    if (place_hold !== hold)
      fail($sformatf("placement hold %0b in the cycle after the setup of 0x%04h = %0d, expected %0b",
                     place_hold, addr, field, hold));
    if (cut) begin
      presetn = 1'b0;
      psel    = 1'b0;
      penable = 1'b0;
    end else begin
      penable = 1'b1;
      if (!pready) fail("write to WIN_TOL or RX_RESET_LEAD not ready in its first access cycle");
      if (pslverr !== refuse)
        fail($sformatf("write 0x%04h = %0d PSLVERR %0b, expected %0b (busy %0b)", addr, field,
                       pslverr, refuse, busy_setup));
    end
    tick();
    presetn = 1'b1;
    psel    = 1'b0;
    penable = 1'b0;
    sched_busy = 1'b0;
    if (place_hold !== hold) fail("placement hold not held for a second cycle");
    tick();
    if (place_hold) fail("placement hold longer than two cycles");
    if (!cut && !refuse) begin
      reg_model[addr] = merged & (addr == A_WIN_TOL ? 32'h0000_00FF : 32'h0000_FFFF);
      writes_kept++;
    end
    if (refuse) raises_refused++;
    else if (is_raise) raises_taken++;
    rd_check(addr, reg_model[addr]);
    check_cfg();
  endtask

  task automatic test_raises();
    logic [15:0] addrs[2] = '{A_WIN_TOL, A_RX_RESET_LEAD};
    $display("tb_regs: raises of WIN_TOL and RX_RESET_LEAD against the schedule's busy state");
    raises_refused = 0;
    raises_taken = 0;
    writes_kept = 0;
    lead_write(A_WIN_TOL, 32'd2);
    lead_write(A_RX_RESET_LEAD, 32'd16);

    // Raise while busy, refused and read back unchanged; the same raise on
    // an idle schedule, taken; busy only in the access cycle, taken
    raise_access(A_WIN_TOL, 32'd40, 4'hF, 1'b1, 1'b1, 1'b0);
    raise_access(A_WIN_TOL, 32'd40, 4'hF, 1'b0, 1'b0, 1'b0);
    raise_access(A_WIN_TOL, 32'd41, 4'hF, 1'b0, 1'b1, 1'b0);
    raise_access(A_RX_RESET_LEAD, 32'd100, 4'hF, 1'b1, 1'b0, 1'b0);
    raise_access(A_RX_RESET_LEAD, 32'd100, 4'hF, 1'b0, 1'b1, 1'b0);

    // Lower and equal values while busy, taken. RX_RESET_LEAD up to the lead
    // in use is not a raise, whatever is stored.
    raise_access(A_WIN_TOL, 32'd41, 4'hF, 1'b1, 1'b1, 1'b0);
    raise_access(A_WIN_TOL, 32'd3, 4'hF, 1'b1, 1'b1, 1'b0);
    raise_access(A_RX_RESET_LEAD, 32'd100, 4'hF, 1'b1, 1'b1, 1'b0);
    raise_access(A_RX_RESET_LEAD, 32'd0, 4'hF, 1'b1, 1'b1, 1'b0);
    raise_access(A_RX_RESET_LEAD, 32'(lead_in_use()), 4'hF, 1'b1, 1'b1, 1'b0);
    raise_access(A_RX_RESET_LEAD, 32'(lead_in_use()) + 1, 4'hF, 1'b1, 1'b1, 1'b0);

    // Strobes decide the value: no strobe on the field is no raise, and a
    // raise in the upper byte of RX_RESET_LEAD alone is one
    raise_access(A_WIN_TOL, 32'd200, 4'hE, 1'b1, 1'b1, 1'b0);
    raise_access(A_RX_RESET_LEAD, 32'h0000_0100, 4'h2, 1'b1, 1'b1, 1'b0);
    raise_access(A_RX_RESET_LEAD, 32'h0000_0100, 4'h2, 1'b0, 1'b0, 1'b0);
    raise_access(A_WIN_TOL, 32'hFFFF_FF00, 4'hE, 1'b1, 1'b1, 1'b0);

    // Cut by i_presetn in the access cycle: no effect, the hold still comes
    raise_access(A_WIN_TOL, 32'd255, 4'hF, 1'b0, 1'b0, 1'b1);
    raise_access(A_RX_RESET_LEAD, 32'd65535, 4'hF, 1'b0, 1'b0, 1'b1);
    raise_access(A_WIN_TOL, 32'd255, 4'hF, 1'b1, 1'b1, 1'b1);

    // Random values, strobes and busy states
    repeat (200) begin
      raise_access(addrs[rnd() % 2], rnd() % 2 == 0 ? rnd() : rnd() % 300, 4'(rnd()), rnd() % 2 == 0,
                   rnd() % 2 == 0, rnd() % 16 == 0);
    end

    // STATUS.SCHED_BUSY follows the input in the read's setup cycle
    sched_busy = 1'b1;
    rd_check(16'(hdr_addr(0)), hdr_addr(39));
    sched_busy = 1'b0;
    rd_check(16'(hdr_addr(0)), '0);
    $display("RESULT: %0d raises refused, %0d taken, %0d writes kept", raises_refused, raises_taken,
             writes_kept);
    if (raises_refused < 10 || raises_taken < 10) fail("raises not exercised both ways");
  endtask

  task automatic test_errors();
    logic [15:0] undefined[] = '{
        16'h000C,
        16'h0028,
        16'h002C,
        16'h0068,
        16'h006C,
        16'h007C,
        16'h0198,
        16'h01FC,
        16'h0240,
        16'h0800,
        16'h0FFC,
        16'h2C00,
        16'h3000,
        16'hFFFC
    };
    logic [15:0] read_only[] = '{
        16'h0000,
        16'h0008,
        16'h0018,
        16'h001C,
        16'h0074,
        16'h0088,
        16'h008C,
        16'h0090,
        16'h010C,
        16'h0180,
        16'h0184,
        16'h0194,
        16'h0204,
        16'h023C,
        16'h1404,
        16'h180C,
        16'h1C00,
        16'h2010,
        16'h2404,
        16'h2BFC
    };
    logic [15:0] stats_addr[] = '{16'h0094, 16'h0098, 16'h0300, 16'h037C, 16'h4000, 16'h4064, 16'hBFFC};
    int requests_before;
    $display("tb_regs: PSLVERR cases");
    foreach (undefined[i]) begin
      rd_check(undefined[i], '0, 1'b1);
      wr_check(undefined[i], rnd(), 4'hF, 1'b1);
    end
    requests_before = disc_requests + grant_requests;
    foreach (read_only[i]) wr_check(read_only[i], rnd(), 4'hF, 1'b1);
    if (disc_requests + grant_requests != requests_before)
      fail("write to a read-only window reached a unit");
    rd_check(16'(hdr_addr(3)), '0);
    rd_check(16'(hdr_addr(4)), '0);
    // Without the statistics unit its addresses read zero, and STATS_CMD
    // refuses writes
    foreach (stats_addr[i]) begin
      rd_check(stats_addr[i], '0);
      wr_check(stats_addr[i], rnd(), 4'hF, 1'b1);
    end
    if (stats_cmd_valid || stats_host_valid) fail("statistics request without the statistics unit");
    // Address bits [1:0] are ignored
    rd_check(16'h0001, hdr_reg_reset(0));
    rd_check(16'h0003, hdr_reg_reset(0));
    check_all_flops();
  endtask

  task automatic test_status_inputs();
    $display("tb_regs: status, counters and LLID bitmaps");
    for (int n = 0; n < EV_N; n++) counts[n] = rnd();
    sym_count = rnd();
    for (int w = 0; w < LLID_N / 32; w++) begin
      registered[32*w+:32] = rnd();
      active[32*w+:32] = rnd();
    end
    last_reg   = llid_t'(rnd());
    last_dereg = llid_t'(rnd());
    disc_hold  = 1'b1;
    dba_status = 2'(rnd());
    dba_passes = rnd();
    dba_rpt_drop = rnd();
    tick();
    rd_check(16'(hdr_addr(27)), (dba_status.busy ? hdr_addr(30) : 0) | 32'(dba_status.overload));
    rd_check(16'(hdr_addr(28)), dba_passes);
    rd_check(16'(hdr_addr(29)), dba_rpt_drop);
    dba_status   = '0;
    dba_passes   = '0;
    dba_rpt_drop = '0;
    for (int n = 0; n < EV_N; n++) rd_check(16'(hdr_addr(5) + 4 * n), counts[n]);
    rd_check(16'(hdr_addr(6)), sym_count);
    for (int w = 0; w < LLID_N / 32; w++) begin
      rd_check(16'(hdr_addr(7) + 4 * w), registered[32*w+:32]);
      rd_check(16'(hdr_addr(8) + 4 * w), active[32*w+:32]);
    end
    rd_check(16'(hdr_addr(1)), {8'd0, last_dereg, 8'd0, last_reg});
    rd_check(16'(hdr_addr(0)), hdr_addr(19));
    disc_hold = 1'b0;
    tick();
    rd_check(16'(hdr_addr(0)), '0);
    apb(1'b0, 16'(hdr_addr(2)), '0, '0, rd, err, waits);
    // Read data is taken in the setup cycle, two edges before this point
    if (err || rd != now.tq - 32'd2) fail($sformatf("LOCAL_TIME %0d, now %0d", rd, now.tq));
  endtask

  task automatic pulse_event(input int ev);
    evt_in = '0;
    evt_in[ev] = 1'b1;
    tick();
    evt_in = '0;
    tick();
  endtask

  // The allocator's overload pulse is an input of its own, not an event
  task automatic pulse_irq_source(input int irq_bit, input int ev);
    if (irq_bit == IRQ_DBA_OVERLOAD) begin
      dba_overload = 1'b1;
      tick();
      dba_overload = 1'b0;
      tick();
    end else begin
      pulse_event(ev);
    end
  endtask

  task automatic test_irq();
    int ev_of[IRQ_N];
    logic [31:0] irq_addr;
    irq_addr = 32'h0010;
    $display("tb_regs: interrupt status, enables and W1C");
    ev_of[IRQ_REG_DONE] = EV_REG_DONE;
    ev_of[IRQ_DEREG] = EV_DEREG;
    ev_of[IRQ_FEC_BUF_FATAL] = EV_FEC_BUF_FATAL;
    ev_of[IRQ_DENY] = EV_DENY;
    ev_of[IRQ_GATE_CANCEL] = EV_DS_GATE_CANCEL;
    ev_of[IRQ_BURST_MISSED] = EV_BURST_MISSED;
    ev_of[IRQ_BURST_UNEXPECTED] = EV_BURST_UNEXPECTED;
    ev_of[IRQ_HGRANT_OVERFLOW] = EV_HGRANT_OVERFLOW;
    ev_of[IRQ_DBA_OVERLOAD] = -1;
    wr_check(16'h0014, '0);
    reg_model[32'h0014] = '0;
    // Events that are not interrupts set nothing
    for (int ev = 0; ev < EV_N; ev++) begin
      bit is_irq = 1'b0;
      for (int b = 0; b < IRQ_N; b++) if (ev_of[b] == ev) is_irq = 1'b1;
      if (!is_irq) pulse_event(ev);
    end
    rd_check(16'(irq_addr), '0);
    if (hdr_addr(31) != 32'(1) << IRQ_DBA_OVERLOAD) fail("DBA_OVERLOAD bit differs from the header");
    for (int b = 0; b < IRQ_N; b++) begin
      pulse_irq_source(b, ev_of[b]);
      rd_check(16'(irq_addr), 32'(1) << b);
      if (irq) fail("interrupt raised with its enable clear");
      wr_check(16'h0014, 32'(1) << b);
      tick();
      if (!irq) fail($sformatf("interrupt %0d not raised", b));
      wr_check(16'(irq_addr), 32'(1) << b);
      tick();
      if (irq) fail($sformatf("interrupt %0d still raised after W1C", b));
      rd_check(16'(irq_addr), '0);
    end
    // An event in the cycle of the W1C write keeps its bit
    wr_check(16'h0014, 32'hFF);
    reg_model[32'h0014] = 32'hFF;
    pulse_event(EV_DENY);
    fork
      wr_check(16'(irq_addr), 32'(1) << IRQ_DENY);
      begin
        tick();
        evt_in[EV_DENY] = 1'b1;
        tick();
        evt_in[EV_DENY] = 1'b0;
      end
    join
    rd_check(16'(irq_addr), 32'(1) << IRQ_DENY);
    wr_check(16'(irq_addr), 32'hFF);
    rd_check(16'(irq_addr), '0);
    // Clear writes honour the strobes
    pulse_event(EV_DEREG);
    wr_check(16'(irq_addr), 32'hFF, 4'b1110);
    rd_check(16'(irq_addr), 32'(1) << IRQ_DEREG);
    wr_check(16'(irq_addr), 32'hFF);
    // The fatal input holds its bit and STATUS until the datapath reset
    fatal = 1'b1;
    tick();
    fatal = 1'b0;
    tick();
    rd_check(16'(hdr_addr(0)), hdr_addr(18));
    rd_check(16'(irq_addr), 32'(1) << IRQ_FEC_BUF_FATAL);
    if (!irq) fail("fatal interrupt not raised");
    wr_check(16'(irq_addr), 32'hFF);
    rd_check(16'(irq_addr), '0);
    rd_check(16'(hdr_addr(0)), hdr_addr(18));
    wr_check(16'h0014, '0);
    reg_model[32'h0014] = '0;
  endtask

  task automatic test_hgrant();
    int depth;
    grant_req_t g;
    logic [31:0] word;
    depth = hdr_addr(21);
    $display("tb_regs: host grant FIFO and overflow");
    hgrant_ready = 1'b0;
    for (int i = 0; i < depth; i++) begin
      word   = rnd();
      g.disc = 1'b0;
      g.llid = word[23:16];
      g.len  = word[15:0];
      g.last = word[31];
      g.rate_1g = 1'b0;
      hgrant_expect.push_back(g);
      wr_check(16'(hdr_addr(3)), word, 4'(rnd()));
      rd_check(16'(hdr_addr(3) + 4), (i + 1 == depth) ? (hdr_addr(20) | (i + 1)) : i + 1);
    end
    fork
      wr_check(16'(hdr_addr(3)), 32'hDEAD_BEEF);
      begin
        bit seen = 1'b0;
        repeat (5) begin
          @(posedge clk);
          if (evt_out[EV_HGRANT_OVERFLOW]) seen = 1'b1;
          if ((evt_out & ~(evt_vec_t'(1) << EV_HGRANT_OVERFLOW)) != '0)
            fail("register file drove another unit's event");
        end
        if (!seen) fail("no overflow event for a write to a full FIFO");
        #1;
      end
    join
    rd_check(16'h0010, 32'(1) << IRQ_HGRANT_OVERFLOW);
    wr_check(16'h0010, 32'hFF);
    hgrant_ready = 1'b1;
    tick(depth + 4);
    if (hgrant_expect.size() != 0) fail("host grants left in the FIFO");
    rd_check(16'(hdr_addr(3) + 4), '0);
    // Pushes while the consumer takes them
    hgrant_ready = 1'b0;
    repeat (6) begin
      word = rnd();
      hgrant_expect.push_back('{1'b0, word[23:16], word[15:0], word[31], 1'b0});
      wr_check(16'(hdr_addr(3)), word);
    end
    hgrant_ready = 1'b1;
    tick(10);
    if (hgrant_expect.size() != 0) fail("host grants left in the FIFO");
  endtask

  task automatic test_dereg_and_clear();
    int pulses;
    $display("tb_regs: DEREG and CNT_CLEAR");
    hdereg_ready = 1'b0;
    dereg_seen.delete();
    wr_check(16'(hdr_addr(4)), 32'h0000_0155);
    tick();
    if (!hdereg_valid || hdereg_llid != 8'h55) fail("DEREG request not offered");
    wr_check(16'(hdr_addr(4)), 32'h0000_0066, 4'hF, 1'b1);
    hdereg_ready = 1'b1;
    tick();
    hdereg_ready = 1'b0;
    tick();
    if (hdereg_valid) fail("DEREG request still offered after it was taken");
    wr_check(16'(hdr_addr(4)), 32'h0000_0077);
    hdereg_ready = 1'b1;
    tick(2);
    if (dereg_seen.size() != 2 || dereg_seen[0] != 8'h55 || dereg_seen[1] != 8'h77)
      fail("DEREG requests taken wrong");

    pulses = clear_pulses;
    wr_check(16'h0004, hdr_addr(16) | 32'h1);
    reg_model[32'h0004] = 32'h1;
    tick(3);
    if (clear_pulses != pulses + 1) fail("CNT_CLEAR did not pulse once");
    rd_check(16'h0004, 32'h1);
    wr_check(16'h0004, hdr_addr(16), 4'b0001);
    reg_model[32'h0004] = '0;
    tick(3);
    if (clear_pulses != pulses + 1) fail("CNT_CLEAR pulsed without its byte strobe");
    check_cfg();
  endtask

  task automatic test_llid_cfg();
    int llid;
    logic [31:0] value;
    $display("tb_regs: LLID_CFG window");
    for (int i = 0; i < 200; i++) begin
      llid  = int'(rnd() % LLID_N);
      value = rnd();
      cfg_wr_expect.push_back('{llid_t'(llid), value & 32'hFFFF_7FFF});
      wr_check(16'(hdr_addr(9) + 4 * llid), value, 4'(rnd()), 1'b0, ram_wait_max);
      lcfg_model[llid] = value & 32'hFFFF_7FFF;  // bit 15 is not a field
      if (cfg_wr_expect.size() != 0) fail("LLID_CFG write not passed on");
      llid = int'(rnd() % LLID_N);
      rd_check(16'(hdr_addr(9) + 4 * llid), lcfg_model[llid], 1'b0, ram_wait_max);
    end
  endtask

  task automatic test_reports();
    int llid;
    bit seen;
    longint start;
    $display("tb_regs: LLID_REPORT window under REPORT traffic");
    rpt_pct = 40;
    for (int i = 0; i < 300; i++) begin
      llid  = int'(rnd() % RPT_LLIDS);
      start = cycle;
      apb(1'b0, 16'(hdr_addr(10) + 4 * llid), '0, '0, rd, err, waits);
      if (err || waits > ram_wait_max) fail("LLID_REPORT read error or too slow");
      // A REPORT taken shortly before or during the read may be seen by this
      // read or the next, so any value replaced since the setup cycle passes
      seen = rd == rpt_model[llid];
      foreach (rpt_hist_value[llid][h]) begin
        if (rpt_hist_cycle[llid][h] >= start - 2 && rd == rpt_hist_value[llid][h]) seen = 1'b1;
      end
      if (!seen)
        fail($sformatf("LLID_REPORT[%0d] 0x%08h, expected 0x%08h", llid, rd, rpt_model[llid]));
    end
    rpt_pct = 0;
    tick(4);
    for (int n = 0; n < RPT_LLIDS; n++)
      rd_check(16'(hdr_addr(10) + 4 * n), rpt_model[n], 1'b0, ram_wait_max);
  endtask

  task automatic test_remote_windows();
    host_req_t r;
    int table_idx;
    logic [31:0] expect_value;
    $display("tb_regs: remote windows at each answer latency");
    for (int latency = 1; latency <= REMOTE_LATENCY_MAX; latency++) begin
      disc_latency  = latency;
      grant_latency = latency;
      repeat (20) begin
        table_idx = int'(rnd() % 5);
        r = '0;
        r.llid = llid_t'(rnd());
        if (table_idx == 0) begin
          expect_value = remote_value(1'b1, r);
          rd_check(16'(hdr_addr(11) + 4 * r.llid), expect_value, 1'b0, ram_wait_max);
        end else begin
          r.sel = 2'(table_idx - 1);
          expect_value = remote_value(1'b0, r);
          rd_check(16'(hdr_addr(12 + table_idx - 1) + 4 * r.llid), expect_value, 1'b0,
                   ram_wait_max);
        end
      end
    end
    disc_latency  = 2;
    grant_latency = 2;
  endtask

  task automatic test_presetn();
    host_req_t r;
    $display("tb_regs: i_presetn in mid-access");
    wr_check(16'h004C, 32'd777);
    reg_model[32'h004C] = 32'd777;
    hgrant_ready = 1'b0;
    wr_check(16'(hdr_addr(3)), 32'h8003_0010);
    hgrant_expect.push_back('{1'b0, 8'h03, 16'h0010, 1'b1, 1'b0});
    disc_latency = REMOTE_LATENCY_MAX;

    // Abandon a remote read after three wait states
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'(hdr_addr(12) + 4 * 5);
    tick();
    penable = 1'b1;
    tick(3);
    presetn = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    tick();
    presetn = 1'b1;

    // The next window access starts in the first cycle after the reset
    r = '0;
    r.sel = 2'd2;
    r.llid = 8'd9;
    fork
      rd_check(16'(hdr_addr(14) + 4 * 9), remote_value(1'b0, r), 1'b0, ram_wait_max);
      begin
        @(posedge clk);
        if (pready || pslverr) fail("PREADY or PSLVERR not idle after i_presetn");
        #1;
      end
    join

    // A cut in the first access cycle, with the answer to the cut read as late
    // as a unit may give it. The next read of the same unit waits for that
    // answer and one of the other unit does not, and both keep the bound.
    grant_latency = REMOTE_LATENCY_MAX;
    for (int same = 0; same < 2; same++) begin
      for (int cut_grant = 0; cut_grant < 2; cut_grant++) begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = 1'b0;
        paddr   = cut_grant ? 16'(hdr_addr(11) + 4 * 7) : 16'(hdr_addr(13) + 4 * 7);
        tick();
        penable = 1'b1;
        presetn = 1'b0;
        tick();
        presetn = 1'b1;
        psel    = 1'b0;
        penable = 1'b0;
        r = '0;
        r.llid = 8'd12;
        if (cut_grant == same) begin
          rd_check(16'(hdr_addr(11) + 4 * 12), remote_value(1'b1, r), 1'b0, ram_wait_max);
        end else begin
          r.sel = 2'd3;
          rd_check(16'(hdr_addr(15) + 4 * 12), remote_value(1'b0, r), 1'b0, ram_wait_max);
        end
        if (same == 0 && waits > 5) fail($sformatf("read of the other unit after a cut waited %0d cycles", waits));
        tick(8);
      end
    end
    grant_latency = 2;

    // An LLID_CFG write cut short still lands
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'(hdr_addr(9) + 4 * 21);
    pwdata  = 32'h8123_4567;
    pstrb   = 4'hF;
    // The allocator sees every write that reaches the table
    cfg_wr_expect.push_back('{8'd21, 32'h8123_4567 & 32'hFFFF_7FFF});
    tick();
    penable = 1'b1;
    presetn = 1'b0;
    tick();
    presetn = 1'b1;
    psel    = 1'b0;
    penable = 1'b0;
    lcfg_model[21] = 32'h8123_4567 & 32'hFFFF_7FFF;
    rd_check(16'(hdr_addr(9) + 4 * 21), lcfg_model[21], 1'b0, ram_wait_max);

    // A flop access in the first cycle after the reset
    presetn = 1'b0;
    tick();
    presetn = 1'b1;
    rd_check(16'h004C, 32'd777);
    rd_check(16'(hdr_addr(3) + 4), 32'd1);

    // Flop writes cut short after setup and in the access cycle never land
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h004C;
    pwdata  = 32'd555;
    pstrb   = 4'hF;
    tick();
    presetn = 1'b0;
    psel    = 1'b0;
    tick();
    presetn = 1'b1;
    rd_check(16'h004C, 32'd777);

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h0030;
    pwdata  = 32'h0000_ABCD;
    pstrb   = 4'hF;
    tick();
    presetn = 1'b0;
    penable = 1'b1;
    tick();
    presetn = 1'b1;
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(16'h0030, reg_model[32'h0030]);
    check_cfg();
    disc_latency = 2;
    hgrant_ready = 1'b1;
    tick(3);
    if (hgrant_expect.size() != 0) fail("host grant lost across i_presetn");
  endtask

  task automatic test_datapath_reset();
    $display("tb_regs: i_rst_n in mid-access and the sweep");
    disc_latency = REMOTE_LATENCY_MAX;
    fork
      begin
        apb(1'b0, 16'(hdr_addr(13) + 4 * 7), '0, '0, rd, err, waits);
        if (!err) fail("access cut by i_rst_n did not end in PSLVERR");
      end
      begin
        tick(3);
        rst_n = 1'b0;
        tick(2);
      end
    join
    // Any access while the datapath is held in reset ends in error
    rd_check(16'h0000, '0, 1'b1);
    wr_check(16'h0030, 32'd99, 4'hF, 1'b1);
    datapath_reset(1);
    disc_latency = 2;
    // First cycle after the reset: a flop register answers, a window errs
    rd_check(16'(hdr_addr(0)), hdr_addr(17));
    rd_check(16'(hdr_addr(9)), '0, 1'b1);
    check_all_flops();
    check_cfg();
    wait_sweep();
    for (int n = 0; n < LLID_N; n += 17) begin
      rd_check(16'(hdr_addr(9) + 4 * n), '0, 1'b0, ram_wait_max);
      rd_check(16'(hdr_addr(10) + 4 * n), '0, 1'b0, ram_wait_max);
    end
  endtask

  task automatic test_stats_window();
    logic [15:0] grants_addr;
    logic [31:0] cmd_snapshot;
    int cmds_before;
    int grants;
    $display("tb_regs: statistics commands in the sweep, and a MIB read cut by i_presetn");
    grants_addr = 16'(hdr_addr(35) + 128 * 5 + 4 * hdr_addr(38));
    cmd_snapshot = 32'(hdr_addr(36)) | 32'd5;
    to_stats = 1'b1;

    // Commands in the sweep end in PSLVERR and never reach the unit
    datapath_reset(1);
    cmds_before = unit_cmds;
    wr_check(16'(hdr_addr(32)), cmd_snapshot, 4'hF, 1'b1);
    wr_check(16'(hdr_addr(32)), 32'(hdr_addr(37)), 4'hF, 1'b1);
    if (!sweep_busy) fail("statistics commands did not fall in the sweep");
    tick(2);
    if (unit_cmds != cmds_before) fail("a statistics command in the sweep reached the unit");
    rd_check(16'(hdr_addr(33)), '0);
    wait_sweep();

    // GRANTS of link 5, the slowest counter to read
    grants = 3 + rnd() % 10;
    for (int i = 0; i < grants; i++) begin
      unit_grant_link = '0;
      unit_grant_link.valid = 1'b1;
      unit_grant_link.link = 8'd5;
      unit_grant_link.cnt = MIB_GRANTS;
      unit_grant_link.inc = 3'd1;
      tick();
    end
    unit_grant_link = '0;
    tick(20);
    unit_age_max = 0;
    rd_check(grants_addr, 32'(grants), 1'b0, ram_wait_max);
    if (unit_age_max != 4) fail($sformatf("GRANTS answered in %0d cycles, not 4", unit_age_max));

    // A cut in the first access cycle leaves the read out until the unit
    // answers, and the read that follows at once waits for it.
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = grants_addr;
    tick();
    penable = 1'b1;
    presetn_stats = 1'b0;
    tick();
    presetn_stats = 1'b1;
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(grants_addr, 32'(grants), 1'b0, ram_wait_max);
    $display("tb_regs: MIB read after a cut MIB read took %0d wait states", waits);
    if (waits != ram_wait_max) fail($sformatf("MIB read after a cut took %0d wait states, not the worst case %0d", waits, ram_wait_max));
    if (unit_age_max != 4) fail($sformatf("slowest MIB answer %0d cycles, not 4", unit_age_max));

    // After the sweep a snapshot completes and takes the count
    wr_check(16'(hdr_addr(32)), cmd_snapshot);
    for (int poll = 0; poll < 8; poll++) begin
      apb(1'b0, 16'(hdr_addr(33)), '0, '0, rd, err, waits);
      if (!rd[0]) break;
    end
    if (err || rd != 32'h0000_0500) fail($sformatf("STATS_STATUS 0x%08h after a snapshot of link 5", rd));
    rd_check(16'(hdr_addr(34) + 4 * hdr_addr(38)), 32'(grants));
    rd_check(grants_addr, '0, 1'b0, ram_wait_max);
    to_stats = 1'b0;
  endtask

  task automatic test_back_to_back();
    logic [31:0] value;
    $display("tb_regs: back-to-back mixed accesses");
    repeat (200) begin
      case (rnd() % 4)
        0: rd_check(16'h0048, reg_model[32'h0048]);
        1: begin
          value = rnd() & 32'hFFFF;
          wr_check(16'h0048, value);
          reg_model[32'h0048] = value;
        end
        2: begin
          value = rnd();
          cfg_wr_expect.push_back('{8'd33, value & 32'hFFFF_7FFF});
          wr_check(16'(hdr_addr(9) + 4 * 33), value, 4'hF, 1'b0, ram_wait_max);
          lcfg_model[33] = value & 32'hFFFF_7FFF;
        end
        default: rd_check(16'(hdr_addr(9) + 4 * 33), lcfg_model[33], 1'b0, ram_wait_max);
      endcase
    end
    check_cfg();
  endtask

  initial begin
    longint seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    errors = 0;
    cycle = 0;
    reports_taken = 0;
    clear_pulses = 0;
    ram_wait_max = hdr_addr(23);
    disc_latency = 2;
    grant_latency = 2;
    rpt_pct = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    evt_in = '0;
    fatal = 1'b0;
    disc_hold = 1'b0;
    registered = '0;
    active = '0;
    last_reg = '0;
    last_dereg = '0;
    counts = '0;
    sym_count = '0;
    dba_status = '0;
    dba_passes = '0;
    dba_rpt_drop = '0;
    dba_overload = 1'b0;
    cfg_wr_pulses = 0;
    hgrant_ready = 1'b1;
    hdereg_ready = 1'b1;
    sched_busy = 1'b0;
    to_stats = 1'b0;
    unit_grant_link = '0;
    unit_age_max = 0;
    unit_cmds = 0;
    rst_n = 1'b0;
    presetn = 1'b0;
    presetn_stats = 1'b0;
    tick(3);
    rst_n   = 1'b1;
    presetn = 1'b1;
    presetn_stats = 1'b1;
    load_reset_model();
    for (int i = 0; i < LLID_N; i++) lcfg_model[i] = '0;

    test_reset_values();
    wait_sweep();
    for (int n = 0; n < LLID_N; n += 51) rd_check(16'(hdr_addr(9) + 4 * n), '0, 1'b0, ram_wait_max);
    test_rw_registers();
    test_reset_lead();
    test_raises();
    test_errors();
    test_status_inputs();
    test_irq();
    test_hgrant();
    test_dereg_and_clear();
    test_llid_cfg();
    test_reports();
    test_remote_windows();
    test_back_to_back();
    test_presetn();
    test_datapath_reset();
    test_stats_window();
    test_rw_registers();
    if (cfg_wr_expect.size() != 0) fail("LLID_CFG writes not passed on");

    $display("tb_regs: %0d LLID_CFG writes passed on", cfg_wr_pulses);
    $display("tb_regs: %0d remote requests, %0d reports taken", disc_requests + grant_requests,
             reports_taken);
    errors += disc_faults + grant_faults;
    $display("tb_regs: %0d errors", errors);
    if (errors == 0) $display("tb_regs: PASS");
    else $error("tb_regs: FAIL");
    $finish;
  end

endmodule
