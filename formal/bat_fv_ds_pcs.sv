// Proof harness of the PCS FEC buffer under MAC Control's sideband rule.
module bat_fv_ds_pcs
  import bat_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_sweep_busy,
    input xgmii_blk_t [SLOTS-1:0] i_xgmii,
    input ds_side_t   [SLOTS-1:0] i_side
);

  logic [PMA_W-1:0] pma_data;
  logic laser_en;
  logic fatal;
  evt_vec_t evt;

  bat_ds_pcs u_pcs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sweep_busy  (i_sweep_busy),
      .i_xgmii       (i_xgmii),
      .i_side        (i_side),
      .o_pma_data    (pma_data),
      .o_pma_laser_en(laser_en),
      .o_fatal       (fatal),
      .o_evt         (evt)
  );

  // RESET AND SWEEP
  // Reset comes first, and the sweep ends once per reset.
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

endmodule

bind bat_ds_pcs bat_fv_ds_pcs_chk #(
    .ASSUME_SIDE(1'b1)
) u_fv_chk (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_sweep_busy(i_sweep_busy),
    .i_xgmii     (i_xgmii),
    .i_side      (i_side),
    .e_live_r    (e_live_r),
    .c_live_r    (c_live_r),
    .s_live_r    (s_live_r),
    .r_live_r    (r_live_r),
    .e_idle_r    (e_idle_r),
    .pos_r       (pos_r),
    .deficit_r   (deficit_r),
    .line_pos_r  (line_pos_r),
    .occ_r       (occ_r),
    .bound_r     (bound_r),
    .read_count  (read_count),
    .overflow    (overflow),
    .fatal_r     (fatal_r)
);
