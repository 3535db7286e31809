+incdir+../../../rtl
../../../rtl/mdl_pkg.sv
../../../rtl/mdl_ras_pkg.sv
../../../rtl/mdl_rq.sv
../../../rtl/mdl_mshr_issue.sv
../../../rtl/mdl_mshr_class.sv
../../../rtl/mdl_mshr_decide.sv
../../../rtl/mdl_mshr_search.sv
../../../rtl/mdl_mshr_count.sv
../../../rtl/mdl_mshr_victim.sv
../../../rtl/mdl_mshr_reserve.sv
../../../rtl/mdl_mshr_write.sv
../../../rtl/mdl_mshr.sv
tb_mshr.sv
