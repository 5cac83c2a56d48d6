rtl/bat_pkg.sv
rtl/bat_ram_1p.sv
rtl/bat_ram_2p.sv
rtl/bat_fifo.sv
rtl/bat_grant_rtt.sv
rtl/bat_grant_list.sv
rtl/bat_grant.sv
formal/bat_fv_grant_chk.sv
formal/bat_fv_grant_list_chk.sv
formal/bat_fv_grant_bind.sv
dv/unit/dba/tb_grant_1g.sv
