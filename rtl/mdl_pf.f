+incdir+.
mdl_pf_pkg.sv
mdl_ram_2p.sv
macros/fakeregfile_128x64.sv
mdl_pf_train.sv
mdl_pf_delta.sv
mdl_pf_queue.sv
mdl_pf_pht.sv
mdl_pf.sv
