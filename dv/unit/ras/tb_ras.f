+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
../../../rtl/mdl_secded_pkg.sv
../../../rtl/mdl_secded_enc.sv
../../../rtl/mdl_secded_dec.sv
../../../rtl/mdl_fifo.sv
-F ../../../rtl/mdl_ras.f
tb_ras.sv
