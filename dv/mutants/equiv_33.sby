[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# The delineation stage of bat_us1g_pcs against its mutated copy, both from
# reset, with the gearbox facts assumed and the reachable-state facts proved
# in bat_mut_us1g_pcs_frame. The whole unit was tried first with pdr, which
# did not end within the time that CI allows.
# The mutated copy is read alone and renamed, and its state, history and
# early bytes become ports, so that the miter can compare them with the
# unchanged copy read beside it.
read_slang --ignore-assertions gate/rtl/bat_pkg.sv gate/rtl/bat_us1g_pkg.sv gate/rtl/bat_us1g_pcs_hist.sv gate/rtl/bat_us1g_pcs_frame.sv --top bat_us1g_pcs_frame
rename bat_us1g_pcs_frame bat_us1g_pcs_frame_gate
expose bat_us1g_pcs_frame_gate/w:state_r bat_us1g_pcs_frame_gate/w:out_r bat_us1g_pcs_frame_gate/w:hist_r
read_slang gold/rtl/bat_pkg.sv gold/rtl/bat_us1g_pkg.sv gold/rtl/bat_us1g_pcs_hist.sv gold/rtl/bat_us1g_pcs_frame.sv bat_mut_us1g_pcs_frame.sv --top bat_mut_us1g_pcs_frame
prep -top bat_mut_us1g_pcs_frame
# Selects past the end of a vector leave undefined bits, which both copies
# get as zero
flatten
opt -full
techmap
opt -fast
setundef -zero

[files]
gold
gate
bat_mut_us1g_pcs_frame.sv
