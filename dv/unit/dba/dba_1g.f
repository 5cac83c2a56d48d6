rtl/bat_pkg.sv
rtl/bat_dba_pkg.sv
rtl/bat_ram_1p.sv
rtl/bat_ram_2p.sv
rtl/bat_fifo.sv
rtl/bat_dba_recip.sv
rtl/bat_dba_size.sv
rtl/bat_dba_rpt.sv
rtl/bat_dba_scan.sv
rtl/bat_dba_excess.sv
rtl/bat_dba_issue.sv
rtl/bat_dba.sv
dv/unit/dba/tb_dba_1g.sv
dv/tb/bat_cover.sv
dv/tb/bat_cover_dba.sv
