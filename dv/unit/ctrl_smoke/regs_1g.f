rtl/bat_pkg.sv
rtl/bat_stats_pkg.sv
rtl/bat_ram_1p.sv
rtl/bat_ram_2p.sv
rtl/bat_fifo.sv
rtl/bat_regs_pkg.sv
rtl/bat_regs_win.sv
rtl/bat_regs.sv
dv/unit/ctrl_smoke/tb_regs_1g.sv
dv/tb/bat_cover.sv
