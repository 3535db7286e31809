[tasks]
entries4
entries16

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
entries4: read_slang -D FORMAL +incdir+rtl -G MSHR_ENTRIES=4 rtl/mdl_pkg.sv rtl/mdl_mshr_class.sv rtl/mdl_mshr_decide.sv formal/mdl_mshr_decide_ref.sv formal/mdl_mshr_decide_equiv.sv --top mdl_mshr_decide_equiv
entries16: read_slang -D FORMAL +incdir+rtl -G MSHR_ENTRIES=16 rtl/mdl_pkg.sv rtl/mdl_mshr_class.sv rtl/mdl_mshr_decide.sv formal/mdl_mshr_decide_ref.sv formal/mdl_mshr_decide_equiv.sv --top mdl_mshr_decide_equiv
prep -top mdl_mshr_decide_equiv

[files]
rtl/ ../rtl/
formal/ ../formal/
