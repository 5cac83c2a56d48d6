-f rtl/bat_olt.f
dv/tb/bat_tb_reset_x.sv
