[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24
timeout 900

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -C formal/ds_rtl.units rtl/bat_pkg.sv rtl/bat_ds_mac_pkg.sv formal/bat_fv_ds_side_rule.sv formal/bat_fv_ds_mac_chk.sv formal/bat_fv_ds_mac.sv --top bat_fv_ds_mac
prep -top bat_fv_ds_mac
# No data byte reaches the rule, so beat data, the FCS and the GATE cancel
# inputs are left free.
cutpoint bat_ds_mac_tx/beat bat_ds_mac_tx/fcs bat_ds_mac_mpcp/late_r bat_ds_mac_mpcp/inactive_r

[files]
rtl/bat_pkg.sv rtl/bat_pkg.sv
rtl/bat_ds_mac_pkg.sv rtl/bat_ds_mac_pkg.sv
rtl/bat_fifo.sv rtl/bat_fifo.sv
rtl/bat_ds_mac_crc.sv rtl/bat_ds_mac_crc.sv
rtl/bat_ds_mac_ingress.sv rtl/bat_ds_mac_ingress.sv
rtl/bat_ds_mac_mpcp.sv rtl/bat_ds_mac_mpcp.sv
rtl/bat_ds_mac_sched.sv rtl/bat_ds_mac_sched.sv
rtl/bat_ds_mac_tx.sv rtl/bat_ds_mac_tx.sv
rtl/bat_ds_mac.sv rtl/bat_ds_mac.sv
rtl/bat_rs_enc.sv rtl/bat_rs_enc.sv
rtl/bat_ds_pcs_enc.sv rtl/bat_ds_pcs_enc.sv
rtl/bat_ds_pcs.sv rtl/bat_ds_pcs.sv
formal/ds_rtl.units formal/ds_rtl.units
formal/bat_fv_ds_side_rule.sv formal/bat_fv_ds_side_rule.sv
formal/bat_fv_ds_mac_chk.sv formal/bat_fv_ds_mac_chk.sv
formal/bat_fv_ds_mac.sv formal/bat_fv_ds_mac.sv
