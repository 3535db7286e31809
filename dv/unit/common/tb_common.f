+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
-F ../../../rtl/mdl_common.f
tb_common.sv
