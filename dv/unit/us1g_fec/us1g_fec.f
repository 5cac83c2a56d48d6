rtl/bat_pkg.sv
rtl/bat_fifo.sv
rtl/bat_ram_2p.sv
rtl/bat_us1g_fec.sv
dv/unit/us1g_fec/tb_us1g_fec.sv
