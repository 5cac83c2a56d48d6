[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40
timeout 600

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -C formal/ds_rtl.units rtl/bat_pkg.sv rtl/bat_ds_mac_pkg.sv formal/bat_fv_ds_side_rule.sv formal/bat_fv_ds_pcs_chk.sv formal/bat_fv_ds_pcs.sv --top bat_fv_ds_pcs
prep -top bat_fv_ds_pcs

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
formal/bat_fv_ds_pcs_chk.sv formal/bat_fv_ds_pcs_chk.sv
formal/bat_fv_ds_pcs.sv formal/bat_fv_ds_pcs.sv
