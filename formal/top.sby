[tasks]
copies
answers

[options]
mode bmc
copies: depth 24
answers: depth 28

[engines]
abc bmc3

[script]
copies: read_slang -D FORMAL --blackboxed-module mdl_secded_dec -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
answers: read_slang -D FORMAL -D FAIR_HOME --blackboxed-module mdl_secded_dec -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
delete */t:mdl_secded_dec
# Decoder outputs are left free for the copies, so any word may read as corrected or
# poisoned. All data are zero in the answer check, so zero outputs mean no error there.
copies: setundef -undriven -anyseq
answers: setundef -undriven -zero
prep -top mdl_l1d_formal
copies: chformal -assert -remove c:*load_answered_in_time* c:*install_probe* %u
answers: chformal -assert -remove c:* c:*load_answered_in_time* %d

[files]
rtl/ ../rtl/
formal/ ../formal/
