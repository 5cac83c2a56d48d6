# Mutant 1 against the unchanged PCS. The encoder and the RS encoder are
# unchanged and left as black boxes. s_count_r and s_live_r stay unmatched, so
# both fall inside the partition that drives write_count.
[gold]
read_slang -D SYNTHESIS gold/rtl/bat_pkg.sv gold/rtl/bat_ds_pcs_enc.sv gold/rtl/bat_rs_enc.sv gold/rtl/bat_ds_pcs.sv --top bat_ds_pcs --blackboxed-module bat_rs_enc --blackboxed-module bat_ds_pcs_enc
prep -top bat_ds_pcs
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/bat_pkg.sv gate/rtl/bat_ds_pcs_enc.sv gate/rtl/bat_rs_enc.sv gate/rtl/bat_ds_pcs.sv --top bat_ds_pcs --blackboxed-module bat_rs_enc --blackboxed-module bat_ds_pcs_enc
prep -top bat_ds_pcs
memory_map

[match *]
gold-nomatch s_count_r
gate-nomatch s_count_r
gold-nomatch s_live_r
gate-nomatch s_live_r

[strategy simple]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
