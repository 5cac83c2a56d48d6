[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -C formal/ds_rtl.units rtl/bat_pkg.sv rtl/bat_ds_mac_pkg.sv formal/bat_fv_ds_side_rule.sv formal/bat_fv_ds_mac_chk.sv formal/bat_fv_ds_mac.sv formal/bat_fv_ds_mac_bind.sv --top bat_fv_ds_mac
prep -top bat_fv_ds_mac
# No data byte reaches the rule, so the beat data, the FCS, the preamble LLID
# and the GATE cancel inputs are left free. The count stops the run if a name
# no longer matches.
select -assert-count 5 w:u_mac.u_tx.beat3_r w:u_mac.u_tx.fcs3_r w:u_mac.u_sched.start_llid w:u_mac.u_mpcp.late_r w:u_mac.u_mpcp.inactive_r
cutpoint w:u_mac.u_tx.beat3_r w:u_mac.u_tx.fcs3_r w:u_mac.u_sched.start_llid w:u_mac.u_mpcp.late_r w:u_mac.u_mpcp.inactive_r
# The FIFO becomes flops and wide cells are split by use, so that the data
# bits left without a reader are removed.
memory_map
opt_clean
splitcells
opt_clean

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
formal/bat_fv_ds_mac_bind.sv formal/bat_fv_ds_mac_bind.sv
