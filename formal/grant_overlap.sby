[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20
timeout 600

[engines]
smtbmc bitwuzla

[script]
# The list RAM is read on its own, at the list's size and without its
# assertions, because the RAM wrappers select SRAM macros under SYNTHESIS.
read_slang --no-synthesis-define --ignore-assertions rtl/bat_ram_2p.sv --top bat_ram_2p -G DEPTH=512 -G WIDTH=106
read_slang --no-synthesis-define -D FORMAL -C formal/grant_rtl.units -Wno-undefined-param-override rtl/bat_pkg.sv rtl/bat_grant_rtt.sv rtl/bat_grant_list.sv rtl/bat_grant.sv formal/bat_fv_grant_list_chk.sv formal/bat_fv_grant_chk.sv formal/bat_fv_grant.sv --top bat_fv_grant
prep -top bat_fv_grant

[files]
rtl/bat_pkg.sv rtl/bat_pkg.sv
rtl/bat_fifo.sv rtl/bat_fifo.sv
rtl/bat_ram_1p.sv rtl/bat_ram_1p.sv
rtl/bat_ram_2p.sv rtl/bat_ram_2p.sv
rtl/bat_grant_rtt.sv rtl/bat_grant_rtt.sv
rtl/bat_grant_list.sv rtl/bat_grant_list.sv
rtl/bat_grant.sv rtl/bat_grant.sv
formal/grant_rtl.units formal/grant_rtl.units
formal/bat_fv_grant_list_chk.sv formal/bat_fv_grant_list_chk.sv
formal/bat_fv_grant_chk.sv formal/bat_fv_grant_chk.sv
formal/bat_fv_grant.sv formal/bat_fv_grant.sv
