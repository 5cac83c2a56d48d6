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
rtl/bat_rs_enc.sv
rtl/bat_ds_pcs_enc.sv
rtl/bat_ds_pcs.sv
formal/bat_fv_ds_side_rule.sv
formal/bat_fv_ds_pcs_chk.sv
formal/bat_fv_ds_mac_chk.sv
formal/bat_fv_ds_pcs_bind.sv
formal/bat_fv_ds_mac_bind.sv
+incdir+dv/unit/ds
dv/unit/ds/tb_ds_pkg.sv
dv/unit/ds/tb_ds.sv
dv/tb/bat_cover.sv
