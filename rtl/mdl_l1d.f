+incdir+.
mdl_pkg.sv
mdl_victim.sv
mdl_wb.sv
mdl_snp.sv
mdl_l1d.sv
