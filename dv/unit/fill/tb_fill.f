+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
../../../rtl/mdl_ras_pkg.sv
../../../rtl/mdl_fill_pkg.sv
-F ../../../rtl/mdl_common.f
../../../rtl/mdl_link_ids.sv
../../../rtl/mdl_link.sv
../../../rtl/mdl_fill_buffer.sv
../../../rtl/mdl_ufill_decide.sv
../../../rtl/mdl_ufill.sv
../../tb/mdl_tb_cover_ufill.sv
tb_fill.sv
