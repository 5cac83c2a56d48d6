// The 1G registers of bat_regs, with the 1G path built in and without it.
module tb_regs_1g;
  import bat_pkg::*;

  localparam int BUILDS = 2;  // [0] without the 1G path, [1] with it
  localparam int COUNTS_1G = 5;

  localparam logic [15:0] A_CTRL = 16'h0004;
  localparam logic [15:0] A_LASER_ON_1G = 16'h00A0;
  localparam logic [15:0] A_LASER_OFF_1G = 16'h00A4;
  localparam logic [15:0] A_SYNC_TIME_1G = 16'h00A8;
  localparam logic [15:0] A_COUNT_1G = 16'h0184;
  localparam logic [15:0] A_AFTER_1G = 16'h0198;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic presetn;
  logic sweep_busy;
  llid_t sweep_addr;
  time_t now;
  int errors;
  int checks;
  int build;  // the register file the APB master reaches

  logic [63:0] rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR tb_regs_1g: build %0d, %s", build, msg);
  endtask

  always @(posedge clk) begin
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

  // DUTS
  logic psel, penable, pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [BUILDS-1:0][31:0] prdata;
  logic [BUILDS-1:0] pready;
  logic [BUILDS-1:0] pslverr;
  cfg_t cfg[BUILDS];
  logic [COUNTS_1G-1:0][31:0] counts_1g;
  logic [EV_N-1:0][31:0] counts;

  for (genvar b = 0; b < BUILDS; b++) begin : g_build
    /* verilator lint_off PINCONNECTEMPTY */
    bat_regs #(
        .STATS_EN(1'b0),
        .US1G_EN (b == 1)
    ) u_dut (
        .i_clk             (clk),
        .i_rst_n           (rst_n),
        .i_presetn         (presetn),
        .i_psel            (psel && build == b),
        .i_penable         (penable && build == b),
        .i_pwrite          (pwrite),
        .i_paddr           (paddr),
        .i_pwdata          (pwdata),
        .i_pstrb           (pstrb),
        .i_pprot           (3'd0),
        .o_prdata          (prdata[b]),
        .o_pready          (pready[b]),
        .o_pslverr         (pslverr[b]),
        .o_irq             (),
        .o_cfg             (cfg[b]),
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
        .o_hgrant_valid    (),
        .o_hgrant          (),
        .i_hgrant_ready    (1'b1),
        .o_hdereg_valid    (),
        .o_hdereg_llid     (),
        .i_hdereg_ready    (1'b1),
        .i_rpt_valid       (1'b0),
        .i_rpt             ('0),
        .o_rpt_ready       (),
        .o_disc_host_valid (),
        .o_disc_host       (),
        .i_disc_host_ack   (1'b0),
        .i_disc_host_rdata ('0),
        .o_grant_host_valid(),
        .o_grant_host      (),
        .i_grant_host_ack  (1'b0),
        .i_grant_host_rdata('0),
        .o_cfg_wr_valid    (),
        .o_cfg_wr          (),
        .i_dba_status      ('0),
        .i_dba_passes      ('0),
        .i_dba_rpt_drop    ('0),
        .i_dba_overload    (1'b0),
        .o_cnt_clear       (),
        .i_counts          (counts),
        .i_sym_count       ('0),
        .i_counts_1g       (counts_1g),
        .o_stats_cmd_valid (),
        .o_stats_cmd       (),
        .i_stats_status    ('0),
        .i_stats_snap      ('0),
        .o_stats_host_valid(),
        .o_stats_host      (),
        .i_stats_host_ack  (1'b0),
        .i_stats_host_rdata('0),
        .o_evt             ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // APB MASTER
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    while (!pready[build] && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    if (!pready[build]) fail($sformatf("no PREADY for 0x%04h", addr));
    if (waited != 0) fail($sformatf("0x%04h took %0d wait states", addr, waited));
    rdata  = prdata[build];
    slverr = pslverr[build];
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected,
                          input bit expect_err = 1'b0);
    logic [31:0] rd;
    bit err;
    apb(1'b0, addr, '0, '0, rd, err);
    checks++;
    if (err != expect_err) fail($sformatf("read 0x%04h PSLVERR %0b", addr, err));
    if (rd !== expected) fail($sformatf("read 0x%04h gave 0x%08h, expected 0x%08h", addr, rd, expected));
  endtask

  task automatic wr_check(input logic [15:0] addr, input logic [31:0] value,
                          input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rd;
    bit err;
    apb(1'b1, addr, value, strb, rd, err);
    if (err != expect_err) fail($sformatf("write 0x%04h PSLVERR %0b", addr, err));
  endtask

  // MODEL
  // The register values a write leaves, from the register map: the [15:0]
  // value after byte strobes, then the clamps of the 1G overheads.
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] value,
                                        input logic [3:0] strb);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old & ~mask) | (value & mask);
  endfunction

  function automatic logic [31:0] stored(input logic [15:0] addr, input logic [31:0] old,
                                         input logic [31:0] value, input logic [3:0] strb);
    logic [31:0] word;
    int field;
    word  = merge(old, value, strb);
    field = int'(word[15:0]);
    case (addr)
      A_LASER_ON_1G:  field = field > 16_383 ? 16_383 : field;
      A_SYNC_TIME_1G: field = field > 16_383 ? 16_383 : field < 4 ? 4 : field;
      default:        ;
    endcase
    return 32'(field);
  endfunction

  logic [31:0] model[logic [15:0]];
  logic [31:0] ctrl_model;

  task automatic model_reset();
    model[A_LASER_ON_1G] = 32'd32;
    model[A_LASER_OFF_1G] = 32'd32;
    model[A_SYNC_TIME_1G] = 32'd54;
    ctrl_model = '0;
  endtask

  task automatic check_all(input string when);
    rd_check(A_CTRL, ctrl_model);
    rd_check(A_LASER_ON_1G, model[A_LASER_ON_1G]);
    rd_check(A_LASER_OFF_1G, model[A_LASER_OFF_1G]);
    rd_check(A_SYNC_TIME_1G, model[A_SYNC_TIME_1G]);
    if (cfg[build].laser_on_1g != model[A_LASER_ON_1G][15:0]
        || cfg[build].laser_off_1g != model[A_LASER_OFF_1G][15:0]
        || cfg[build].sync_time_1g != model[A_SYNC_TIME_1G][15:0]
        || cfg[build].disc_en != ctrl_model[0] || cfg[build].disc_rate != ctrl_model[2:1]
        || cfg[build].fec_1g != ctrl_model[3])
      fail($sformatf("configuration output differs from the registers %s", when));
  endtask

  // A CTRL write: DISC_RATE 3 stores 2, and without the 1G path DISC_RATE and
  // FEC_1G stay zero
  task automatic write_ctrl(input logic [31:0] value, input logic [3:0] strb);
    logic [31:0] word;
    wr_check(A_CTRL, value, strb);
    word = merge(ctrl_model, value, strb);
    ctrl_model[0] = word[0];
    if (build == 1) begin
      ctrl_model[2:1] = word[2:1] == 2'd3 ? 2'd2 : word[2:1];
      ctrl_model[3]   = word[3];
    end
  endtask

  task automatic write_1g(input logic [15:0] addr, input logic [31:0] value, input logic [3:0] strb);
    wr_check(addr, value, strb);
    model[addr] = stored(addr, model[addr], value, strb);
  endtask

  task automatic run_build();
    logic [15:0] addrs[3] = '{A_LASER_ON_1G, A_LASER_OFF_1G, A_SYNC_TIME_1G};
    logic [31:0] edges[] = '{
        32'd0,
        32'd1,
        32'd3,
        32'd4,
        32'd5,
        32'd54,
        32'd16_382,
        32'd16_383,
        32'd16_384,
        32'd32_768,
        32'hFFFF,
        32'hFFFF_FFFF,
        32'h0001_0000
    };
    $display("tb_regs_1g: build %0d, reset values", build);
    model_reset();
    check_all("after reset");

    $display("tb_regs_1g: build %0d, CTRL fields", build);
    for (int v = 0; v < 16; v++) begin
      write_ctrl(32'(v), 4'hF);
      check_all($sformatf("after CTRL = %0d", v));
    end
    repeat (40) begin
      write_ctrl(rnd() & 32'hFFFF_FEFF, 4'(rnd()));
      check_all("after a random CTRL write");
    end

    // Without the 1G path the overheads still hold what is written; the
    // edge values are left to the build with it.
    $display("tb_regs_1g: build %0d, 1G overheads and clamps", build);
    foreach (addrs[a]) begin
      if (build == 1) begin
        foreach (edges[e]) begin
          write_1g(addrs[a], edges[e], 4'hF);
          check_all($sformatf("after 0x%04h = 0x%0h", addrs[a], edges[e]));
        end
      end
      repeat (30) begin
        if (build == 1) write_1g(addrs[a], rnd(), 4'(rnd()));
        else write_1g(addrs[a], 32'(4 + rnd() % 16_380), 4'hF);
        check_all($sformatf("after a random write of 0x%04h", addrs[a]));
      end
    end

    $display("tb_regs_1g: build %0d, 1G port counters", build);
    for (int c = 0; c < COUNTS_1G; c++) begin
      for (int i = 0; i < COUNTS_1G; i++) counts_1g[i] = rnd();
      rd_check(16'(A_COUNT_1G + 4 * c), build == 1 ? counts_1g[c] : '0);
      wr_check(16'(A_COUNT_1G + 4 * c), rnd(), 4'hF, 1'b1);
    end
    rd_check(A_AFTER_1G, '0, 1'b1);

    // The APB reset leaves the configuration alone, the datapath reset restores it
    $display("tb_regs_1g: build %0d, resets", build);
    write_ctrl(32'hF, 4'hF);
    write_1g(A_LASER_ON_1G, 32'd1000, 4'hF);
    write_1g(A_LASER_OFF_1G, 32'd2000, 4'hF);
    write_1g(A_SYNC_TIME_1G, 32'd3000, 4'hF);
    @(negedge clk);
    presetn = 1'b0;
    repeat (2) @(negedge clk);
    presetn = 1'b1;
    check_all("after i_presetn");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    check_all("after i_rst_n");
  endtask

  initial begin
    longint seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'hC2B2_AE3D_27D4_EB4F ^ 64'(seed);
    errors = 0;
    checks = 0;
    build = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    counts = '0;
    counts_1g = '0;
    presetn = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    presetn = 1'b1;
    rst_n = 1'b1;
    for (int b = 0; b < BUILDS; b++) begin
      build = b;
      run_build();
    end
    $display("tb_regs_1g: %0d reads checked, %0d errors", checks, errors);
    if (errors == 0 && checks > 500) $display("tb_regs_1g: PASS");
    else $error("tb_regs_1g: FAIL");
    $finish;
  end

endmodule
