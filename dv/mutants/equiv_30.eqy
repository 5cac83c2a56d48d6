# Mutant 30 against the unchanged excess stage. The RAM wrapper is a black box,
# and the files are read without SYNTHESIS so that its macro branch, which
# needs the PDK's models, is never elaborated. The four signals that may
# differ stay unmatched and every other entity is collected into one
# partition, so the induction sees the pipeline valids with the amounts.
[gold]
read_slang --no-synthesis-define --ignore-assertions gold/rtl/bat_pkg.sv gold/rtl/bat_dba_pkg.sv gold/rtl/bat_ram_2p.sv gold/rtl/bat_dba_excess.sv --top bat_dba_excess --blackboxed-module bat_ram_2p
prep -top bat_dba_excess
memory_map

[gate]
read_slang --no-synthesis-define --ignore-assertions gate/rtl/bat_pkg.sv gate/rtl/bat_dba_pkg.sv gate/rtl/bat_ram_2p.sv gate/rtl/bat_dba_excess.sv --top bat_dba_excess --blackboxed-module bat_ram_2p
prep -top bat_dba_excess
memory_map

[match *]
gold-nomatch r2_short_r
gate-nomatch r2_short_r
gold-nomatch r2_give
gate-nomatch r2_give
gold-nomatch r3_give_r
gate-nomatch r3_give_r
gold-nomatch r3_entry
gate-nomatch r3_entry

[collect *]
group *

[strategy sby]
use sby
depth 6
engine smtbmc bitwuzla
