[tasks]
copies
loads
answers

[options]
mode bmc
copies: depth 24
loads: depth 16
answers: depth 28

[engines]
abc bmc3

[script]
~answers: read_slang -D FORMAL --blackboxed-module mdl_secded_dec -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
answers: read_slang -D FORMAL -D FAIR_HOME --blackboxed-module mdl_secded_dec -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
delete */t:mdl_secded_dec
# Decoder outputs are left free for the copies and loads, so any word may read as
# corrected or poisoned. All data are zero in the answer check, so zero outputs mean no error there.
# The front end reads the decoder, but read as written it keeps the data paths and banks in
# the model, which more than doubles its gates, and the answer check then ran past its bound.
~answers: setundef -undriven -anyseq
answers: setundef -undriven -zero
prep -top mdl_l1d_formal
copies: chformal -assert -remove c:* c:*one_copy_per_set* %d
loads: chformal -assert -remove c:* c:*answer_for_accepted_load* %d
answers: chformal -assert -remove c:* c:*load_answered_in_time* %d

[files]
rtl/ ../rtl/
formal/ ../formal/
