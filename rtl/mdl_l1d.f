+incdir+.
mdl_pkg.sv
-F mdl_common.f
-F mdl_ras.f
-F mdl_amo.f
-F mdl_pf.f
mdl_arr.sv
mdl_csr.sv
mdl_fill_pkg.sv
mdl_pipe_pkg.sv
mdl_victim.sv
mdl_wb.sv
mdl_snp.sv
mdl_link_ids.sv
mdl_link.sv
mdl_fill_buffer.sv
mdl_ufill_decide.sv
mdl_ufill.sv
mdl_rq.sv
mdl_mshr_issue.sv
mdl_mshr_class.sv
mdl_mshr_decide.sv
mdl_mshr_search.sv
mdl_mshr_count.sv
mdl_mshr_victim.sv
mdl_mshr_reserve.sv
mdl_mshr_write.sv
mdl_mshr.sv
mdl_pipe_replay_q.sv
mdl_bank_arb.sv
mdl_line_mover.sv
mdl_pipe_mlane.sv
mdl_pipe_load_lane.sv
mdl_pipe_store_write.sv
mdl_pipe_store_lane.sv
mdl_pipe.sv
mdl_l1d.sv
