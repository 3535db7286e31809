[tasks]
copies
answers

[options]
mode bmc
copies: depth 12
answers: depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --blackboxed-module mdl_secded_dec -G NUM_SETS=2 -G MSHR_ENTRIES=4 -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
# Decoder outputs are left free, so every data word may read as corrected or poisoned
delete */t:mdl_secded_dec
setundef -undriven -anyseq
prep -top mdl_l1d_formal
copies: chformal -assert -remove c:*load_answered_in_time*
answers: chformal -assert -remove c:* c:*load_answered_in_time* %d

[files]
rtl/ ../rtl/
formal/ ../formal/
