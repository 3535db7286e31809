+incdir+.
mdl_pkg.sv
mdl_l1d.sv
