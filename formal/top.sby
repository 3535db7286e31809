[tasks]
copies_loads
answers

[options]
mode bmc
copies_loads: depth 24
answers: depth 28

[engines]
smtbmc yices

[script]
copies_loads: read_slang -D FORMAL --blackboxed-module mdl_secded_dec -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
answers: read_slang -D FORMAL -D FAIR_HOME --blackboxed-module mdl_secded_dec -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
delete */t:mdl_secded_dec
# Decoder outputs are left free for the copies and loads, so any word may read as corrected,
# uncorrectable or poisoned, which the real decoder never shows on the zero data of this top.
# All data are zero in the answer check, so zero outputs mean no error there.
copies_loads: setundef -undriven -anyseq
answers: setundef -undriven -zero
hierarchy -top mdl_l1d_formal
proc
flatten
# The copies and the load answers share one read of the design and one run. The answer
# time needs the fair home node, so it has a task of its own.
copies_loads: chformal -assert -remove c:*load_answered_in_time*
answers: chformal -assert -remove c:* c:*load_answered_in_time* %d
prep -top mdl_l1d_formal

[files]
rtl/ ../rtl/
formal/ ../formal/
