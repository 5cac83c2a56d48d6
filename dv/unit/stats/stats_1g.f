rtl/bat_pkg.sv
rtl/bat_stats_pkg.sv
rtl/bat_ram_2p.sv
rtl/bat_fifo.sv
rtl/bat_time.sv
rtl/bat_stats_port.sv
rtl/bat_stats_bank.sv
rtl/bat_stats_group.sv
rtl/bat_stats.sv
dv/unit/stats/tb_stats.sv
dv/unit/stats/tb_stats_1g.sv
dv/tb/bat_cover.sv
dv/tb/bat_cover_stats.sv
