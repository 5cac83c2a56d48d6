// Reset of bat_olt from unknown state, with every control output checked for X and Z.
`timescale 1ns / 1ps

module bat_tb_reset_x;
  import bat_pkg::*;

  localparam realtime HALF_PERIOD = 6.4;
  localparam realtime SAMPLE_DELAY = 6.0;  // after a falling edge, just before the next rising one
  localparam int SWEEP_CYCLES = 256;
  localparam int CHECK_CYCLES = 600;
  localparam int APB_WAIT_MAX = 8;
  localparam int ERRORS_SHOWN = 40;
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_RTT = 16'h1800;
  localparam logic [31:0] ID_VALUE = 32'hBA70_0101;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  int cycle;
  int reset_cycles;
  int failures;
  int checked;
  string phase = "power-up";

  always #HALF_PERIOD clk = ~clk;

  // Edges since the last edge that saw each reset asserted, -1 before any
  int datapath_after = -1;
  int apb_after = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    datapath_after <= !rst_n ? 0 : datapath_after < 0 ? -1 : datapath_after + 1;
    apb_after <= !presetn ? 0 : apb_after < 0 ? -1 : apb_after + 1;
  end

  // IDLE INPUTS
  logic [AXIS_W-1:0] ds_tdata = '0;
  logic [AXIS_KEEP_W-1:0] ds_tkeep = '0;
  logic ds_tlast = 1'b0;
  logic [AXIS_USER_W-1:0] ds_tuser = '0;
  logic ds_tvalid = 1'b0;
  logic us_tready = 1'b1;
  logic [PMA_W-1:0] pma_rx_data = '0;
  logic pma_rx_sd = 1'b0;
  logic [15:0] pma_rx1g_data = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;

  // OUTPUTS
  logic ds_tready;
  logic [AXIS_W-1:0] us_tdata;
  logic [AXIS_KEEP_W-1:0] us_tkeep;
  logic us_tlast;
  logic [AXIS_USER_W-1:0] us_tuser;
  logic us_tvalid;
  logic [PMA_W-1:0] pma_tx_data;
  logic pma_tx_laser_en;
  logic pma_rx_reset;
  logic pma_rx_rate;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // DUT, the full build
`ifdef BAT_NETLIST
  bat_olt dut (
`else
  bat_olt #(
      .DBA_EN  (1'b1),
      .STATS_EN(1'b1),
      .US1G_EN (1'b1)
  ) dut (
`endif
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

  // CHECKS

  function automatic void check(bit condition, string text);
    if (!condition) begin
      failures++;
      if (failures <= ERRORS_SHOWN) $error("%s at edge %0d (%s)", text, cycle + 1, phase);
    end
  endfunction

  function automatic void check_known(logic value, string port);
    check(!$isunknown(value), $sformatf("%s is %b", port, value));
  endfunction

  // Outputs as the coming edge sees them. Once both resets have been seen,
  // every control output must be known. A payload signal counts only while
  // its valid is high, but the line carries blocks on every cycle.
  function automatic void check_outputs();
    if (datapath_after < 0 || apb_after < 0) return;
    checked++;
    check_known(ds_tready, "o_ds_tready");
    check_known(us_tvalid, "o_us_tvalid");
    if (us_tvalid === 1'b1) check_known(us_tlast, "o_us_tlast");
    check_known(pma_tx_laser_en, "o_pma_tx_laser_en");
    check_known(pma_rx_reset, "o_pma_rx_reset");
    check_known(pma_rx_rate, "o_pma_rx_rate");
    check_known(irq, "o_irq");
    check_known(pready, "o_pready");
    check_known(pslverr, "o_pslverr");
    check(!$isunknown(pma_tx_data), "o_pma_tx_data has X or Z bits");

    // Through the datapath reset and its sweep no beat is taken and the laser stays off
    if (datapath_after < SWEEP_CYCLES) begin
      check(ds_tready === 1'b0, $sformatf("o_ds_tready is %b in reset or sweep", ds_tready));
      check(pma_tx_laser_en === 1'b0, $sformatf(
            "o_pma_tx_laser_en is %b in reset or sweep", pma_tx_laser_en));
    end

    // Nothing arrives, no window is placed and no interrupt is enabled
    check(us_tvalid === 1'b0, $sformatf("o_us_tvalid is %b with no burst received", us_tvalid));
    check(pma_rx_reset === 1'b0, $sformatf(
          "o_pma_rx_reset is %b with no window placed", pma_rx_reset));
    check(pma_rx_rate === 1'b0, $sformatf("o_pma_rx_rate is %b before any 1G window", pma_rx_rate));
    check(irq === 1'b0, $sformatf("o_irq is %b with IRQ_ENABLE at zero", irq));

    // APB outputs are zero outside the completing cycle
    if (!(psel && penable)) begin
      check(pready === 1'b0, $sformatf("o_pready is %b outside an access", pready));
      check(pslverr === 1'b0, $sformatf("o_pslverr is %b outside an access", pslverr));
      check(prdata === '0, $sformatf("o_prdata is %h outside an access", prdata));
    end
  endfunction

  always @(negedge clk) begin
    #SAMPLE_DELAY;
    check_outputs();
  end

  // STIMULUS
  // Inputs change on the falling edge, so the next rising edge takes them.

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // An APB read whose setup phase is taken at the next rising edge
  task automatic apb_read(input logic [15:0] address, output logic [31:0] data, output logic error,
                          output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #SAMPLE_DELAY;
      if (pready === 1'b1 || waits == APB_WAIT_MAX) break;
      waits++;
      @(negedge clk);
    end
    check(pready === 1'b1, $sformatf(
          "read of 0x%04h waited more than %0d cycles", address, APB_WAIT_MAX));
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
  endtask

  // The read starts in the first cycle after a reset ends
  task automatic read_id_first();
    logic [31:0] data;
    logic error;
    int waits;
    string text;
    apb_read(A_ID, data, error, waits);
    text = $sformatf(
        "ID read in the first cycle after reset: 0x%08h, PSLVERR %b, %0d wait states",
        data,
        error,
        waits
    );
    check(data === ID_VALUE && error === 1'b0 && waits == 0, text);
  endtask

  initial begin
    logic [31:0] data;
    logic error;
    int waits;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    $display("reset check, %0d cycle(s) of reset", reset_cycles);

    // POWER-UP
    // Both resets are asserted from time zero and every input is idle.
    wait_cycles(reset_cycles);
    rst_n   = 1'b1;
    presetn = 1'b1;
    wait_cycles(CHECK_CYCLES);

    // DATAPATH RESET ALONE
    phase = "i_rst_n alone";
    rst_n = 1'b0;
    wait_cycles(reset_cycles);
    rst_n = 1'b1;
    read_id_first();
    apb_read(A_RTT, data, error, waits);
    check(error === 1'b1 && data === '0, $sformatf(
          "RTT window read in the sweep: 0x%08h, PSLVERR %b", data, error));
    wait_cycles(CHECK_CYCLES);

    // APB RESET ALONE
    phase   = "i_presetn alone";
    presetn = 1'b0;
    wait_cycles(reset_cycles);
    presetn = 1'b1;
    read_id_first();
    apb_read(A_RTT, data, error, waits);
    check(error === 1'b0 && data === '0, $sformatf(
          "RTT window read after the sweep: 0x%08h, PSLVERR %b", data, error));
    wait_cycles(CHECK_CYCLES);

    $display("RESULT: reset_x reset_cycles=%0d checked_cycles=%0d failures=%0d", reset_cycles,
             checked, failures);
    if (failures != 0) $error("reset check: %0d failure(s)", failures);
    else $display("reset check passed");
    $finish;
  end

endmodule
