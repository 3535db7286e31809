+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
../../../rtl/mdl_victim.sv
tb_victim.sv
