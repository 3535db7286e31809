+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
../../../rtl/mdl_secded_pkg.sv
../../../rtl/mdl_secded_enc.sv
../../../rtl/mdl_secded_dec.sv
../../../rtl/mdl_ras_pkg.sv
-F ../../../rtl/mdl_amo.f
tb_amo.sv
