+incdir+.
mdl_amo_pkg.sv
mdl_amo_alu.sv
mdl_amo.sv
