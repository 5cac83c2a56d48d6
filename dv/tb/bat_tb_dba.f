+define+BAT_DBA_EN=1
+define+BAT_US1G_EN=1
-f rtl/bat_olt_dba.f
+incdir+dv/tb
dv/tb/bat_tb_pkg.sv
dv/tb/bat_tb_sb.sv
dv/tb/bat_tb_apb.sv
dv/tb/bat_tb_axis_src.sv
dv/tb/bat_tb_axis_sink.sv
dv/tb/bat_tb_pma.sv
dv/tb/bat_tb.sv
dv/tb/bat_cover.sv
dv/tb/bat_cover_dba.sv
dv/tb/bat_cover_us1g_pcs.sv
dv/tb/bat_cover_us1g_fec.sv
dv/tb/bat_cover_us1g_mac.sv
