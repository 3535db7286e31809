+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
../../../rtl/mdl_ras_pkg.sv
../../../rtl/mdl_rq.sv
../../../rtl/mdl_mshr_issue.sv
../../../rtl/mdl_mshr_decide.sv
../../../rtl/mdl_mshr.sv
tb_mshr.sv
