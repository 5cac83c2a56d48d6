rtl/bat_pkg.sv
rtl/bat_ds_mac_pkg.sv
rtl/bat_ds_mac_crc.sv
rtl/bat_ds_mac_mpcp.sv
dv/unit/ctrl_smoke/tb_ds_mac_mpcp_1g.sv
dv/tb/bat_cover.sv
