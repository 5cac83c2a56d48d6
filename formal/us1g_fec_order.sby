[tasks]
bmc
cover

[options]
# A bounded proof of 16 cycles, which at the harness sizes reach a roll-back,
# a buffer drop, a wrap of the buffer pointers and a third frame out (see the
# covers)
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL -C formal/us1g_fec_rtl.units rtl/bat_pkg.sv rtl/bat_us1g_pkg.sv rtl/bat_us1g_fec_pkg.sv formal/bat_fv_us1g_fec_chk.sv formal/bat_fv_us1g_fec.sv --top bat_fv_us1g_fec
prep -top bat_fv_us1g_fec

[files]
rtl/bat_pkg.sv rtl/bat_pkg.sv
rtl/bat_us1g_pkg.sv rtl/bat_us1g_pkg.sv
rtl/bat_us1g_fec_pkg.sv rtl/bat_us1g_fec_pkg.sv
rtl/bat_fifo.sv rtl/bat_fifo.sv
rtl/bat_ram_2p.sv rtl/bat_ram_2p.sv
rtl/bat_us1g_fec_syn.sv rtl/bat_us1g_fec_syn.sv
rtl/bat_us1g_fec_kes.sv rtl/bat_us1g_fec_kes.sv
rtl/bat_us1g_fec_chien.sv rtl/bat_us1g_fec_chien.sv
rtl/bat_us1g_fec_dec.sv rtl/bat_us1g_fec_dec.sv
rtl/bat_us1g_fec_enc.sv rtl/bat_us1g_fec_enc.sv
rtl/bat_us1g_fec_store.sv rtl/bat_us1g_fec_store.sv
rtl/bat_us1g_fec.sv rtl/bat_us1g_fec.sv
formal/us1g_fec_rtl.units formal/us1g_fec_rtl.units
formal/bat_fv_us1g_fec_chk.sv formal/bat_fv_us1g_fec_chk.sv
formal/bat_fv_us1g_fec.sv formal/bat_fv_us1g_fec.sv
