module tb_ds_pcs;
  import bat_pkg::*;

  localparam int EXACT = 0;
  localparam int SKIP = 1;
  localparam int PRIME = 2;
  localparam int IDLE_ONLY = 3;
  localparam int HIGH_WATER_MAX = 48;  // requirements target
  localparam logic [63:0] IDLE_PAYLOAD = 64'h1E;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sweep_busy = 1'b1;
  xgmii_blk_t [SLOTS-1:0] xgmii;
  ds_side_t [SLOTS-1:0] side;
  logic [PMA_W-1:0] pma_data;
  logic laser_en;
  logic fatal;
  evt_vec_t evt;

  always #5 clk = ~clk;

  bat_ds_pcs u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sweep_busy  (sweep_busy),
      .i_xgmii       (xgmii),
      .i_side        (side),
      .o_pma_data    (pma_data),
      .o_pma_laser_en(laser_en),
      .o_fatal       (fatal),
      .o_evt         (evt)
  );

  // DESCRAMBLER
  // Self-synchronizing, so after 58 bits it follows any scrambled stream.
  logic [SCR_W-1:0] descr_state;

  function automatic logic [63:0] descramble(input logic [63:0] payload);
    logic [63:0] plain;
    for (int i = 0; i < 64; i++) begin
      plain[i] = payload[i] ^ descr_state[19] ^ descr_state[0];
      descr_state = {payload[i], descr_state[SCR_W-1:1]};
    end
    return plain;
  endfunction

  function automatic logic is_start_type(input logic [7:0] block_type);
    return block_type == 8'h78 || block_type == 8'h33;
  endfunction

  // RUN
  int errors = 0;
  int compared = 0;
  int idle_checked = 0;
  int sop_checked = 0;
  int fatal_events = 0;
  int high_water = 0;
  int overflows = 0;
  int expected_sop_cycle[$];
  int expected_sop_slot[$];
  int cycle = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  initial begin
    string dir;
    int stim_fd;
    int expect_fd;
    int fields;
    logic stim_rst_n;
    logic stim_sweep;
    logic [63:0] data0, data1;
    logic [7:0] ctrl0, ctrl1;
    logic [11:0] side0, side1;
    int stim_mode;
    int mode;
    logic [PMA_W-1:0] expected;
    int check_ctl;
    int exp_laser, exp_fatal, exp_evt;
    logic stream_on;
    logic overflow_seen;
    logic [BLK_W-1:0] blk;
    logic [63:0] plain;

    if (!$value$plusargs("data_dir=%s", dir)) $fatal(1, "tb: +data_dir is not given");
    stim_fd = $fopen({dir, "/stim.txt"}, "r");
    expect_fd = $fopen({dir, "/expect.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0) $fatal(1, "tb: cannot open the files in %s", dir);

    xgmii = '0;
    side = '0;
    stream_on = 1'b0;
    overflow_seen = 1'b0;
    descr_state = '1;

    while (!$feof(stim_fd)) begin
      fields = $fscanf(stim_fd, "%h %h %h %h %h %h %h %h %d\n", stim_rst_n, stim_sweep, data0, ctrl0,
                       data1, ctrl1, side0, side1, stim_mode);
      if (fields != 9) break;
      fields = $fscanf(expect_fd, "%d %h %d %d %d %d\n", mode, expected, check_ctl, exp_laser,
                       exp_fatal, exp_evt);
      if (fields != 6) $fatal(1, "tb: expect.txt ends early at cycle %0d", cycle);

      @(negedge clk);

      // OUTPUT CHECKS
      if (check_ctl != 0) begin
        if (laser_en !== exp_laser[0]) fail($sformatf("laser %b, expected %0d", laser_en, exp_laser));
        if (fatal !== exp_fatal[0]) fail($sformatf("fatal %b, expected %0d", fatal, exp_fatal));
        if (evt[EV_FEC_BUF_FATAL] !== exp_evt[0]) fail($sformatf("event %b", evt[EV_FEC_BUF_FATAL]));
        if ((evt & ~(evt_vec_t'(1) << EV_FEC_BUF_FATAL)) !== '0) fail("event outside EV_FEC_BUF_FATAL");
      end
      if (evt[EV_FEC_BUF_FATAL] === 1'b1) fatal_events++;
      if (mode == EXACT) begin
        compared++;
        if (pma_data !== expected) fail($sformatf("line %h, expected %h", pma_data, expected));
      end

      // Start blocks found by descrambling the line, checked against the inputs
      if (laser_en === 1'b1 && !stream_on) begin
        stream_on = 1'b1;
        descr_state = '1;
      end
      if (stream_on) begin
        for (int s = 0; s < SLOTS; s++) begin
          blk = pma_data[s*BLK_W+:BLK_W];
          if (blk[1:0] == SH_DATA || blk[1:0] == SH_CTRL) begin
            plain = descramble(blk[BLK_W-1:2]);
            if (mode == IDLE_ONLY) begin
              idle_checked++;
              if (blk[1:0] != SH_CTRL || plain != IDLE_PAYLOAD)
                fail($sformatf("slot %0d not idle after the overflow", s));
            end
            if (blk[1:0] == SH_CTRL && is_start_type(plain[7:0]) && !overflow_seen) begin
              if (expected_sop_cycle.size() == 0) begin
                fail($sformatf("start block in slot %0d with no /S/ sent", s));
              end else begin
                sop_checked++;
                if (expected_sop_cycle[0] != cycle || expected_sop_slot[0] != s)
                  fail($sformatf("/S/ left at cycle %0d slot %0d, expected cycle %0d slot %0d",
                                 cycle, s, expected_sop_cycle[0], expected_sop_slot[0]));
                void'(expected_sop_cycle.pop_front());
                void'(expected_sop_slot.pop_front());
              end
            end
          end
        end
      end

      // Buffer high-water mark, taken for the report
      if (int'(u_dut.occ_r) > high_water) high_water = int'(u_dut.occ_r);
      if (evt[EV_FEC_BUF_FATAL] === 1'b1) overflows++;

      // INPUTS
      // Only the two buffer assertions go off, so the cover properties keep counting
      if (stim_mode == 1 && !overflow_seen) begin
        overflow_seen = 1'b1;
        $assertcontrol(4, 1, 1, 0, tb_ds_pcs.u_dut.a_occupancy_bound);
        $assertcontrol(4, 1, 1, 0, tb_ds_pcs.u_dut.a_no_overflow);
      end
      if (!stim_rst_n) begin
        if (overflow_seen) begin
          $assertcontrol(3, 1, 1, 0, tb_ds_pcs.u_dut.a_occupancy_bound);
          $assertcontrol(3, 1, 1, 0, tb_ds_pcs.u_dut.a_no_overflow);
          if (fatal_events != 1) fail($sformatf("%0d overflow events", fatal_events));
        end
        overflow_seen = 1'b0;
        stream_on = 1'b0;
        expected_sop_cycle.delete();
        expected_sop_slot.delete();
      end
      rst_n = stim_rst_n;
      sweep_busy = stim_sweep;
      xgmii[0] = '{data: data0, ctrl: ctrl0};
      xgmii[1] = '{data: data1, ctrl: ctrl1};
      side[0] = side0;
      side[1] = side1;
      for (int s = 0; s < SLOTS; s++) begin
        if (side[s].sop && stim_rst_n) begin
          expected_sop_cycle.push_back(cycle + L_DS_CYCLES);
          expected_sop_slot.push_back(s);
        end
      end
      cycle++;
    end

    // SUMMARY
    if (compared < 500) fail($sformatf("only %0d cycles compared", compared));
    if (sop_checked < 10) fail($sformatf("only %0d /S/ blocks seen on the line", sop_checked));
    if (overflows == 0 && high_water > HIGH_WATER_MAX)
      fail($sformatf("buffer high-water %0d", high_water));
    $display("RESULT: %0d line cycles compared, %0d /S/ blocks at %0d cycles, %0d idle blocks after overflow",
             compared, sop_checked, L_DS_CYCLES, idle_checked);
    $display("RESULT: FEC buffer high-water %0d blocks", high_water);
    if (errors != 0) $error("tb: %0d errors", errors);
    $finish;
  end

endmodule
