// Simulation binding of the PCS proof checks, with the sideband rule checked at its input.
bind bat_ds_pcs bat_fv_ds_pcs_chk #(
    .ASSUME_SIDE(1'b0)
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
