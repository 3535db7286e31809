+incdir+.
mdl_secded_pkg.sv
mdl_ram_pkg.sv
mdl_secded_enc.sv
mdl_secded_dec.sv
mdl_fifo.sv
mdl_arb_rr.sv
mdl_ram_tile.sv
mdl_ram_1p.sv
macros/fakeram_256x64.sv
macros/fakeram_512x8.sv
macros/fakeram7_256x32.sv
