+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
-F ../../../rtl/mdl_common.f
-F ../../../rtl/mdl_pf.f
tb_pf_delta.sv
