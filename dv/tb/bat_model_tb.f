dv/tb/bat_tb_pkg.sv
dv/tb/bat_model_tb.sv
