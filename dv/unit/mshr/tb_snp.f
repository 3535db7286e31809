+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
../../../rtl/mdl_secded_pkg.sv
../../../rtl/mdl_ras_pkg.sv
../../../rtl/mdl_arb_rr.sv
../../../rtl/mdl_secded_dec.sv
../../../rtl/mdl_victim.sv
../../../rtl/mdl_wb.sv
../../../rtl/mdl_snp.sv
tb_snp.sv
