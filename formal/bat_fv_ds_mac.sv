// Proof harness of the sideband rule at the downstream MAC output.
module bat_fv_ds_mac
  import bat_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_sweep_busy,
    input cfg_t                         i_cfg,
    input time_t                        i_now,
    input logic       [     AXIS_W-1:0] i_tdata,
    input logic       [AXIS_KEEP_W-1:0] i_tkeep,
    input logic                         i_tlast,
    input logic       [AXIS_USER_W-1:0] i_tuser,
    input logic                         i_tvalid,
    input logic       [     LLID_N-1:0] i_llid_registered,
    input logic       [     LLID_N-1:0] i_llid_active,
    input logic                         i_reg_valid,
    input reg_desc_t                    i_reg,
    input logic                         i_gate_valid,
    input gate_desc_t                   i_gate
);

  logic tready;
  logic reg_ready;
  logic reg_sent_valid;
  reg_desc_t reg_sent;
  logic gate_ready;
  logic gate_done_valid;
  gate_done_t gate_done;
  xgmii_blk_t [SLOTS-1:0] xgmii;
  ds_side_t [SLOTS-1:0] side;
  evt_vec_t evt;

  bat_ds_mac u_mac (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_now            (i_now),
      .i_sweep_busy     (i_sweep_busy),
      .i_tdata          (i_tdata),
      .i_tkeep          (i_tkeep),
      .i_tlast          (i_tlast),
      .i_tuser          (i_tuser),
      .i_tvalid         (i_tvalid),
      .o_tready         (tready),
      .i_llid_registered(i_llid_registered),
      .i_llid_active    (i_llid_active),
      .i_reg_valid      (i_reg_valid),
      .i_reg            (i_reg),
      .o_reg_ready      (reg_ready),
      .o_reg_sent_valid (reg_sent_valid),
      .o_reg_sent       (reg_sent),
      .i_gate_valid     (i_gate_valid),
      .i_gate           (i_gate),
      .o_gate_ready     (gate_ready),
      .o_gate_done_valid(gate_done_valid),
      .o_gate_done      (gate_done),
      .o_xgmii          (xgmii),
      .o_side           (side),
      .o_evt            (evt)
  );

  // RESET AND SWEEP
  logic init_r = 1'b1;
  logic started_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) started_r <= 1'b0;
    else if (!i_sweep_busy) started_r <= 1'b1;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && started_r) assume (!i_sweep_busy);
  end

  // CLIENT AND DESCRIPTOR HANDSHAKES
  // Bytes are contiguous from byte 0 and a beat is full unless it is a last
  // beat. An offer is held until it is taken, with its data free because no
  // data byte reaches the property.
  logic tvalid_r;
  logic [AXIS_KEEP_W+AXIS_USER_W:0] beat_r;
  logic reg_wait_r;
  reg_desc_t reg_r;
  logic gate_wait_r;
  gate_desc_t gate_r;

  always_ff @(posedge i_clk) begin
    tvalid_r    <= i_rst_n && i_tvalid && !tready;
    beat_r      <= {i_tkeep, i_tuser, i_tlast};
    reg_wait_r  <= i_rst_n && i_reg_valid && !reg_ready;
    reg_r       <= i_reg;
    gate_wait_r <= i_rst_n && i_gate_valid && !gate_ready;
    gate_r      <= i_gate;
  end

  always_comb begin
    if (i_rst_n) begin
      assume (i_tkeep != '0 && (i_tkeep & (i_tkeep + 1'b1)) == '0);
      if (!i_tlast) assume (i_tkeep == '1);
      if (tvalid_r) assume (i_tvalid && {i_tkeep, i_tuser, i_tlast} == beat_r);
      if (reg_wait_r) assume (i_reg_valid && i_reg == reg_r);
      if (gate_wait_r) assume (i_gate_valid && i_gate == gate_r);
      assume (i_gate.count >= 3'd1 && i_gate.count <= 3'(GATE_GRANTS_MAX));
    end
  end

endmodule
