+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
-F ../../../rtl/mdl_common.f
../../../rtl/mdl_arr.sv
tb_arr.sv
