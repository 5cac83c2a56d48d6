rtl/bat_pkg.sv
rtl/bat_ram_1p.sv
rtl/bat_fifo.sv
rtl/bat_disc_quar.sv
rtl/bat_disc_req.sv
rtl/bat_disc.sv
dv/unit/disc/tb_disc_owner.sv
dv/unit/disc/tb_disc.sv
dv/tb/bat_cover.sv
