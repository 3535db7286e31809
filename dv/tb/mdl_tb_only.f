+incdir+.
+incdir+../tests
mdl_tb_pkg.sv
mdl_tb_pf.sv
mdl_tb_amo_pkg.sv
mdl_tb_load_bfm.sv
mdl_tb_store_bfm.sv
mdl_tb_home.sv
mdl_tb.sv
