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
btor btormc

[script]
# The SECDED decoder is read as written, which keeps the data banks and buffers in the model. The
# word-level model keeps them as arrays and builds in minutes, where the AIG of the answer
# check took 25 minutes and 9.7 GB to build.
~answers: read_slang -D FORMAL -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
answers: read_slang -D FORMAL -D FAIR_HOME -F rtl/mdl_l1d.f formal/mdl_arr_props.sv formal/mdl_l1d_props.sv formal/mdl_l1d_formal.sv --top mdl_l1d_formal
prep -top mdl_l1d_formal
copies: chformal -assert -remove c:* c:*one_copy_per_set* %d
loads: chformal -assert -remove c:* c:*answer_for_accepted_load* %d
answers: chformal -assert -remove c:* c:*load_answered_in_time* %d

[files]
rtl/ ../rtl/
formal/ ../formal/
