rtl/bat_pkg.sv
rtl/bat_us1g_pkg.sv
rtl/bat_ram_1p.sv
rtl/bat_ram_2p.sv
rtl/bat_fifo.sv
rtl/bat_sync.sv
rtl/bat_us_sync_search.sv
rtl/bat_us_sync_win.sv
rtl/bat_us_sync_align.sv
rtl/bat_us_sync_arm.sv
rtl/bat_us_sync.sv
dv/unit/us_sync/tb_us_sync.sv
dv/tb/bat_cover.sv
