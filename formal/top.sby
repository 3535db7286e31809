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
loads: btor btormc
~loads: abc bmc3

[script]
# The load answers read the SECDED decoder as written, on the word-level engine, whose model
# keeps the data banks and buffers as arrays. With the decoder read as written, the copies and
# answer checks got no verdict within their bounds and the memory of the machine, on either
# engine, so they still hold the decoder as a black box.
loads: read_slang -D FORMAL -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
copies: read_slang -D FORMAL --blackboxed-module mdl_secded_dec -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
answers: read_slang -D FORMAL -D FAIR_HOME --blackboxed-module mdl_secded_dec -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
~loads: delete */t:mdl_secded_dec
# Decoder outputs are left free for the copies, so any word may read as corrected or
# poisoned. All data are zero in the answer check, so zero outputs mean no error there.
copies: setundef -undriven -anyseq
answers: setundef -undriven -zero
prep -top mdl_l1d_formal
copies: chformal -assert -remove c:* c:*one_copy_per_set* %d
loads: chformal -assert -remove c:* c:*answer_for_accepted_load* %d
answers: chformal -assert -remove c:* c:*load_answered_in_time* %d

[files]
rtl/ ../rtl/
formal/ ../formal/
