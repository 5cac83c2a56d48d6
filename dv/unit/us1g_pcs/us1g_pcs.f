rtl/bat_pkg.sv
rtl/bat_us1g_pkg.sv
rtl/bat_us1g_pcs_align.sv
rtl/bat_us1g_pcs_dec.sv
rtl/bat_us1g_pcs_hist.sv
rtl/bat_us1g_pcs_frame.sv
rtl/bat_us1g_pcs_win.sv
rtl/bat_us1g_pcs.sv
dv/unit/us1g_pcs/tb_us1g_pcs.sv
dv/tb/bat_cover_us1g_pcs.sv
