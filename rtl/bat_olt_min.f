rtl/bat_pkg.sv
rtl/bat_ram_1p.sv
rtl/bat_ram_2p.sv
rtl/bat_fifo.sv
rtl/bat_sync.sv
rtl/bat_time.sv
rtl/bat_ds_mac.sv
rtl/bat_ds_pcs.sv
rtl/bat_us_sync.sv
rtl/bat_us_fec.sv
rtl/bat_us_mac.sv
rtl/bat_disc.sv
rtl/bat_grant.sv
rtl/bat_regs.sv
rtl/bat_stats_port.sv
rtl/bat_olt.sv
