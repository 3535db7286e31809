[tasks]
entry
request
read
rest

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL +incdir+rtl rtl/mdl_pkg.sv rtl/mdl_mshr_issue.sv rtl/mdl_mshr_decide.sv rtl/mdl_mshr.sv formal/mdl_mshr_props.sv formal/mdl_mshr_formal.sv --top mdl_mshr_formal
prep -top mdl_mshr_formal
entry: chformal -assert -remove c:* c:*one_entry_per_line* %d
request: chformal -assert -remove c:* c:*one_request_per_line* %d
read: chformal -assert -remove c:* c:*one_read_per_line* %d
rest: chformal -assert -remove c:*one_entry_per_line* c:*one_request_per_line* c:*one_read_per_line* %u

[files]
rtl/ ../rtl/
formal/ ../formal/
