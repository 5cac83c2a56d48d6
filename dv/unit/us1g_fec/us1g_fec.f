rtl/bat_pkg.sv
rtl/bat_us1g_pkg.sv
rtl/bat_us1g_fec_pkg.sv
rtl/bat_fifo.sv
rtl/bat_ram_2p.sv
rtl/bat_us1g_fec_syn.sv
rtl/bat_us1g_fec_kes.sv
rtl/bat_us1g_fec_chien.sv
rtl/bat_us1g_fec_dec.sv
rtl/bat_us1g_fec_enc.sv
rtl/bat_us1g_fec_store.sv
rtl/bat_us1g_fec.sv
formal/bat_fv_us1g_fec_chk.sv
dv/unit/us1g_fec/tb_us1g_fec.sv
dv/tb/bat_cover_us1g_fec.sv
