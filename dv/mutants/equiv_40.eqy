# Mutant 40 against the unchanged 1.25 Gb/s MAC. The RAM wrapper is a black
# box, read without SYNTHESIS so that its macro branch is never elaborated.
# The packer data stays unmatched and every other entity is collected into
# one partition, so the induction sees the byte count beside the data.
[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/bat_pkg.sv gold/rtl/bat_us1g_pkg.sv gold/rtl/bat_fifo.sv gold/rtl/bat_ram_2p.sv gold/rtl/bat_us1g_mac_frame.sv gold/rtl/bat_us1g_mac_buf.sv gold/rtl/bat_us1g_mac.sv --top bat_us1g_mac --blackboxed-module bat_ram_2p
prep -top bat_us1g_mac
memory_map

[gate]
read_slang --no-synthesis-define --ignore-assertions gate/rtl/bat_pkg.sv gate/rtl/bat_us1g_pkg.sv gate/rtl/bat_fifo.sv gate/rtl/bat_ram_2p.sv gate/rtl/bat_us1g_mac_frame.sv gate/rtl/bat_us1g_mac_buf.sv gate/rtl/bat_us1g_mac.sv --top bat_us1g_mac --blackboxed-module bat_ram_2p
prep -top bat_us1g_mac
memory_map

[match *]
gold-nomatch pack_data
gate-nomatch pack_data
gold-nomatch u_frame.o_data
gate-nomatch u_frame.o_data
gold-nomatch u_buf.i_data
gate-nomatch u_buf.i_data

[collect *]
group *

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
