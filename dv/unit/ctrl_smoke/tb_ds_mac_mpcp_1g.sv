// MPCP frame fields of both upstream rates, built by bat_ds_mac_mpcp, against the frame layouts.
module tb_ds_mac_mpcp_1g;
  import bat_pkg::*;
  import bat_ds_mac_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  cfg_t cfg;
  time_t now;
  logic reg_valid, reg_ready, gate_valid, gate_ready;
  reg_desc_t reg_desc;
  gate_desc_t gate_desc;
  logic gate_done_valid;
  gate_done_t gate_done;
  logic cand_valid, cand_reg, cand_cancel;
  logic [15:0] cand_llid;
  logic take;
  logic [8*MPCP_BYTES-1:0] frame;
  logic [31:0] fcs;
  tq_t ts;
  reg_desc_t reg_taken;
  evt_vec_t evt;

  bat_ds_mac_mpcp u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_now            (now),
      .i_llid_active    ({LLID_N{1'b1}}),
      .i_reg_valid      (reg_valid),
      .i_reg            (reg_desc),
      .o_reg_ready      (reg_ready),
      .i_gate_valid     (gate_valid),
      .i_gate           (gate_desc),
      .o_gate_ready     (gate_ready),
      .o_gate_done_valid(gate_done_valid),
      .o_gate_done      (gate_done),
      .o_cand_valid     (cand_valid),
      .o_cand_reg       (cand_reg),
      .o_cand_cancel    (cand_cancel),
      .o_cand_llid      (cand_llid),
      .i_take           (take),
      .o_frame          (frame),
      .o_fcs            (fcs),
      .o_ts             (ts),
      .o_reg_taken      (reg_taken),
      .o_evt            (evt)
  );

  always @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= time_add(now, '0, 3'd4);
  end

  logic [63:0] rng_state;
  int errors;
  int frames_1g;
  int frames_10g;
  int fec_bytes;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR tb_ds_mac_mpcp_1g: %s", msg);
  endtask

  typedef logic [7:0] frame_t[MPCP_BYTES];

  function automatic void put16(ref frame_t b, input int at, input logic [15:0] value);
    b[at]   = value[15:8];
    b[at+1] = value[7:0];
  endfunction

  // Expected bytes from offset 0 to the pad, timestamp left zero
  function automatic frame_t expected_reg(input reg_desc_t d);
    frame_t b;
    bit rate_1g;
    foreach (b[i]) b[i] = '0;
    rate_1g = d.rate_1g;
    for (int i = 0; i < 6; i++) begin
      b[i]   = d.mac[47-8*i-:8];
      b[6+i] = cfg.olt_mac[47-8*i-:8];
    end
    put16(b, 12, 16'h8808);
    put16(b, 14, 16'h0005);
    put16(b, 20, {8'h00, d.llid});
    b[22] = d.flags;
    put16(b, 23, rate_1g ? cfg.sync_time_1g : cfg.sync_time);
    b[25] = d.pending;
    put16(b, 26, rate_1g ? cfg.laser_on_1g : cfg.laser_on);
    put16(b, 28, rate_1g ? cfg.laser_off_1g : cfg.laser_off);
    b[30] = (d.flags == 8'h01 && d.fec) ? 8'h01 : 8'h00;
    return b;
  endfunction

  function automatic frame_t expected_gate(input gate_desc_t d);
    frame_t b;
    foreach (b[i]) b[i] = '0;
    for (int i = 0; i < 6; i++) begin
      b[i]   = MPCP_DA[47-8*i-:8];
      b[6+i] = cfg.olt_mac[47-8*i-:8];
    end
    put16(b, 12, 16'h8808);
    put16(b, 14, 16'h0002);
    b[20] = {3'b000, d.disc && d.rate_1g, d.disc, d.count};
    for (int g = 0; g < int'(d.count); g++) begin
      for (int i = 0; i < 4; i++) b[21+6*g+i] = d.grants[g].start[31-8*i-:8];
      put16(b, 25 + 6 * g, d.grants[g].len);
    end
    if (d.disc) put16(b, 27, d.rate_1g ? cfg.sync_time_1g : cfg.sync_time);
    return b;
  endfunction

  // Byte 0 of the frame is in o_frame[7:0]
  task automatic compare(input frame_t want, input string what);
    frame_t got;
    for (int i = 0; i < MPCP_BYTES; i++) got[i] = frame[8*i+:8];
    for (int i = 0; i < MPCP_BYTES; i++) begin
      if (i >= MPCP_TS_OFFSET && i < MPCP_TS_OFFSET + 4) continue;
      if (got[i] !== want[i]) begin
        fail($sformatf("%s byte %0d is %02h, expected %02h", what, i, got[i], want[i]));
        return;
      end
    end
  endtask

  task automatic offer_and_take(input bit is_reg, input string what, input frame_t want);
    int waited = 0;
    @(negedge clk);
    if (is_reg) reg_valid = 1'b1;
    else gate_valid = 1'b1;
    while (!cand_valid && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    if (!cand_valid) begin
      fail($sformatf("%s never became a candidate", what));
    end else begin
      if (cand_reg != is_reg || cand_cancel) fail($sformatf("%s offered wrongly", what));
      compare(want, what);
      take = 1'b1;
      @(negedge clk);
      take = 1'b0;
    end
    reg_valid  = 1'b0;
    gate_valid = 1'b0;
    repeat (5) @(negedge clk);
  endtask

  task automatic random_cfg();
    cfg.olt_mac      = {16'(rnd()), 32'(rnd())};
    cfg.sync_time    = 16'(5 + rnd() % 1000);
    cfg.laser_on     = 16'(rnd());
    cfg.laser_off    = 16'(rnd());
    cfg.sync_time_1g = 16'(4 + rnd() % 16_380);
    cfg.laser_on_1g  = 16'(rnd() % 16_384);
    cfg.laser_off_1g = 16'(rnd());
    cfg.gate_lead    = 16'd625;
  endtask

  initial begin
    longint seed;
    logic [7:0] flag_set[3] = '{REG_FLAG_REGISTER, REG_FLAG_DEREGISTER, REG_FLAG_DENY};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    errors = 0;
    frames_1g = 0;
    frames_10g = 0;
    fec_bytes = 0;
    cfg = '0;
    reg_valid = 1'b0;
    gate_valid = 1'b0;
    reg_desc = '0;
    gate_desc = '0;
    take = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    repeat (400) begin
      random_cfg();
      if (rnd() % 2 == 0) begin
        reg_desc = '0;
        reg_desc.mac = {16'(rnd()), 32'(rnd())};
        reg_desc.llid = llid_t'(rnd());
        reg_desc.flags = flag_set[rnd()%3];
        reg_desc.pending = 8'(rnd());
        reg_desc.rate_1g = rnd() % 2 == 0;
        reg_desc.fec = reg_desc.rate_1g && reg_desc.flags != REG_FLAG_DENY && rnd() % 2 == 0;
        if (reg_desc.rate_1g) frames_1g++;
        else frames_10g++;
        if (reg_desc.fec && reg_desc.flags == REG_FLAG_REGISTER) fec_bytes++;
        offer_and_take(1'b1, $sformatf("REGISTER %p", reg_desc), expected_reg(reg_desc));
      end else begin
        gate_desc = '0;
        gate_desc.disc = rnd() % 2 == 0;
        gate_desc.llid = gate_desc.disc ? '0 : llid_t'(rnd());
        gate_desc.count = gate_desc.disc ? 3'd1 : 3'(1 + rnd() % GATE_GRANTS_MAX);
        gate_desc.rate_1g = gate_desc.disc && rnd() % 2 == 0;
        gate_desc.win_idx = 9'(rnd());
        for (int g = 0; g < GATE_GRANTS_MAX; g++) begin
          gate_desc.grants[g].start = now.tq + 32'd5000 + 32'(1000 * g);
          gate_desc.grants[g].len = 16'(rnd());
        end
        if (gate_desc.rate_1g) frames_1g++;
        else frames_10g++;
        offer_and_take(1'b0, $sformatf("GATE %p", gate_desc), expected_gate(gate_desc));
      end
    end

    $display("tb_ds_mac_mpcp_1g: %0d frames for 1G ONUs, %0d for 10G ONUs, %0d FEC bytes set, %0d errors",
             frames_1g, frames_10g, fec_bytes, errors);
    if (frames_1g == 0 || frames_10g == 0 || fec_bytes == 0) fail("a case was not exercised");
    if (errors == 0) $display("tb_ds_mac_mpcp_1g: PASS");
    else $error("tb_ds_mac_mpcp_1g: FAIL");
    $finish;
  end

endmodule
