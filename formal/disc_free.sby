[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
timeout 600

[engines]
smtbmc boolector

[script]
# The proof runs at 4 LLIDs. The cover runs at 2, where the sweeper comes
# back to an LLID soon enough for a timeout within the depth.
prove: read_slang --no-synthesis-define -D FORMAL -C formal/disc_rtl.units rtl/bat_pkg.sv formal/bat_fv_disc_chk.sv formal/bat_fv_disc.sv --top bat_fv_disc -G LLIDS=4
cover: read_slang --no-synthesis-define -D FORMAL -C formal/disc_rtl.units rtl/bat_pkg.sv formal/bat_fv_disc_chk.sv formal/bat_fv_disc.sv --top bat_fv_disc -G LLIDS=2
prep -top bat_fv_disc

[files]
rtl/bat_pkg.sv rtl/bat_pkg.sv
rtl/bat_fifo.sv rtl/bat_fifo.sv
rtl/bat_ram_1p.sv rtl/bat_ram_1p.sv
rtl/bat_disc_quar.sv rtl/bat_disc_quar.sv
rtl/bat_disc_req.sv rtl/bat_disc_req.sv
rtl/bat_disc.sv rtl/bat_disc.sv
formal/disc_rtl.units formal/disc_rtl.units
formal/bat_fv_disc_chk.sv formal/bat_fv_disc_chk.sv
formal/bat_fv_disc.sv formal/bat_fv_disc.sv
