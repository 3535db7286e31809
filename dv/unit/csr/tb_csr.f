+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
../../../rtl/mdl_ras_pkg.sv
../../../rtl/mdl_csr.sv
tb_csr.sv
