rtl/bat_pkg.sv
rtl/bat_sync.sv
rtl/bat_us_sync_search.sv
rtl/bat_us_sync_win.sv
rtl/bat_us_sync_align.sv
rtl/bat_us_sync.sv
dv/unit/us_smoke/tb_us_sync.sv
dv/tb/bat_cover.sv
