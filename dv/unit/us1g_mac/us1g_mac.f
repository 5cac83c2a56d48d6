rtl/bat_pkg.sv
rtl/bat_us1g_pkg.sv
rtl/bat_fifo.sv
rtl/bat_ram_2p.sv
rtl/bat_us1g_mac_frame.sv
rtl/bat_us1g_mac_buf.sv
rtl/bat_us1g_mac.sv
dv/unit/us1g_mac/tb_us1g_mac.sv
dv/tb/bat_cover_us1g_mac.sv
