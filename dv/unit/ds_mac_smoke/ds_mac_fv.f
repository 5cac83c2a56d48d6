rtl/bat_pkg.sv
rtl/bat_ds_mac_pkg.sv
rtl/bat_fifo.sv
rtl/bat_time.sv
rtl/bat_ds_mac_crc.sv
rtl/bat_ds_mac_ingress.sv
rtl/bat_ds_mac_mpcp.sv
rtl/bat_ds_mac_sched.sv
rtl/bat_ds_mac_tx.sv
rtl/bat_ds_mac.sv
formal/bat_fv_ds_side_rule.sv
formal/bat_fv_ds_mac_chk.sv
formal/bat_fv_ds_mac_bind.sv
dv/unit/ds_mac_smoke/tb_ds_mac.sv
dv/tb/bat_cover.sv
