+incdir+.
mdl_amo_pkg.sv
mdl_amo_alu.sv
mdl_amo_pass.sv
mdl_amo_data.sv
mdl_amo.sv
