+incdir+../../rtl
../../rtl/mdl_pkg.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_512x8.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeregfile_128x64.sv
tb_gate_reset.sv
