rtl/bat_pkg.sv
rtl/bat_dba_pkg.sv
rtl/bat_dba_recip.sv
dv/unit/dba/tb_dba_pkg.sv
dv/unit/dba/tb_dba_recip.sv
dv/tb/bat_cover.sv
