rtl/bat_pkg.sv
rtl/bat_stats_port.sv
dv/unit/ctrl_smoke/tb_stats_port_1g.sv
dv/tb/bat_cover.sv
