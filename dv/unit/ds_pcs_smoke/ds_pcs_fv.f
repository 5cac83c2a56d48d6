rtl/bat_pkg.sv
rtl/bat_ds_pcs_enc.sv
rtl/bat_rs_enc.sv
rtl/bat_ds_pcs.sv
formal/bat_fv_ds_side_rule.sv
formal/bat_fv_ds_pcs_chk.sv
formal/bat_fv_ds_pcs_bind.sv
dv/unit/ds_pcs_smoke/tb_ds_pcs.sv
dv/tb/bat_cover.sv
