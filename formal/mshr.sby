[tasks]
lemmas
ports

[options]
mode prove
lemmas: depth 3
ports: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL +incdir+rtl rtl/mdl_pkg.sv rtl/mdl_ras_pkg.sv rtl/mdl_mshr_issue.sv rtl/mdl_mshr_decide.sv rtl/mdl_mshr_search.sv rtl/mdl_mshr_count.sv rtl/mdl_mshr_victim.sv rtl/mdl_mshr_reserve.sv rtl/mdl_mshr_write.sv rtl/mdl_mshr.sv formal/mdl_mshr_props.sv formal/mdl_mshr_formal.sv --top mdl_mshr_formal
prep -top mdl_mshr_formal
# The lemmas task proves the lemmas of the top and the line properties and assumes nothing of
# the ports task. The ports task assumes all of those and proves the properties of the ports.
lemmas: chformal -assert -remove c:*one_response_per_miss* c:*reclaim_takes_open_prefetch* c:*demand_allocates_within_two* %u %u
ports: chformal -assert -assert2assume c:* c:*one_response_per_miss* c:*reclaim_takes_open_prefetch* c:*demand_allocates_within_two* %u %u %d

[files]
rtl/ ../rtl/
formal/ ../formal/
