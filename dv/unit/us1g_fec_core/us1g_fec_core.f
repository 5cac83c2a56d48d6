rtl/bat_pkg.sv
rtl/bat_us1g_fec_pkg.sv
rtl/bat_fifo.sv
rtl/bat_us1g_fec_syn.sv
rtl/bat_us1g_fec_kes.sv
rtl/bat_us1g_fec_chien.sv
rtl/bat_us1g_fec_dec.sv
dv/unit/us1g_fec_core/tb_us1g_fec_core.sv
