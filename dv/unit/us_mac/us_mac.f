rtl/bat_pkg.sv
rtl/bat_us1g_pkg.sv
rtl/bat_us_mac_pkg.sv
rtl/bat_fifo.sv
rtl/bat_ram_2p.sv
rtl/bat_us_mac_rx.sv
rtl/bat_us_mac_frame.sv
rtl/bat_us_mac_buf.sv
rtl/bat_us_mac_merge.sv
rtl/bat_us_mac.sv
dv/unit/us_mac/tb_us_mac.sv
dv/tb/bat_cover.sv
