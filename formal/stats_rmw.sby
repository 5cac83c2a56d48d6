[tasks]
prove_slow
prove_fast
prove_tail
cover

[options]
prove_slow: mode prove
prove_slow: depth 2
prove_fast: mode prove
prove_fast: depth 2
prove_tail: mode prove
prove_tail: depth 2
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
# The slow task is a bank with two counters and octets, the fast task a bank
# with one counter, and the tail task a slow bank with a count after its octets.
prove_slow: read_slang --no-synthesis-define -D FORMAL -C formal/stats_rtl.units rtl/bat_pkg.sv rtl/bat_stats_pkg.sv formal/bat_fv_stats_chk.sv formal/bat_fv_stats.sv --top bat_fv_stats
prove_fast: read_slang --no-synthesis-define -D FORMAL -C formal/stats_rtl.units rtl/bat_pkg.sv rtl/bat_stats_pkg.sv formal/bat_fv_stats_chk.sv formal/bat_fv_stats.sv --top bat_fv_stats -G FIELDS=1 -G OCTETS=0
prove_tail: read_slang --no-synthesis-define -D FORMAL -C formal/stats_rtl.units rtl/bat_pkg.sv rtl/bat_stats_pkg.sv formal/bat_fv_stats_chk.sv formal/bat_fv_stats.sv --top bat_fv_stats -G TAIL=1
cover: read_slang --no-synthesis-define -D FORMAL -C formal/stats_rtl.units rtl/bat_pkg.sv rtl/bat_stats_pkg.sv formal/bat_fv_stats_chk.sv formal/bat_fv_stats.sv --top bat_fv_stats
prep -top bat_fv_stats

[files]
rtl/bat_pkg.sv rtl/bat_pkg.sv
rtl/bat_stats_pkg.sv rtl/bat_stats_pkg.sv
rtl/bat_ram_2p.sv rtl/bat_ram_2p.sv
rtl/bat_stats_bank.sv rtl/bat_stats_bank.sv
formal/stats_rtl.units formal/stats_rtl.units
formal/bat_fv_stats_chk.sv formal/bat_fv_stats_chk.sv
formal/bat_fv_stats.sv formal/bat_fv_stats.sv
