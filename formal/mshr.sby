[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL +incdir+rtl rtl/mdl_pkg.sv rtl/mdl_ras_pkg.sv rtl/mdl_mshr_issue.sv rtl/mdl_mshr_decide.sv rtl/mdl_mshr_search.sv rtl/mdl_mshr_count.sv rtl/mdl_mshr_victim.sv rtl/mdl_mshr_reserve.sv rtl/mdl_mshr_write.sv rtl/mdl_mshr.sv formal/mdl_mshr_props.sv formal/mdl_mshr_formal.sv --top mdl_mshr_formal
prep -top mdl_mshr_formal

[files]
rtl/ ../rtl/
formal/ ../formal/
