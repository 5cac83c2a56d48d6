rtl/bat_pkg.sv
rtl/bat_ram_1p.sv
rtl/bat_ram_2p.sv
rtl/bat_fifo.sv
rtl/bat_us_fec_syn.sv
rtl/bat_us_fec_ribm.sv
rtl/bat_us_fec_chien.sv
rtl/bat_us_fec_track.sv
rtl/bat_us_fec_lane.sv
rtl/bat_us_fec.sv
dv/unit/us_fec/tb_us_fec.sv
dv/tb/bat_cover.sv
