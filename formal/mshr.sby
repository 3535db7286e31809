[tasks]
lemmas_lines
lemmas_entries
lemmas_ids
lemmas_search
ports

[options]
mode prove
lemmas_lines: depth 1
lemmas_entries: depth 1
lemmas_ids: depth 1
lemmas_search: depth 1
ports: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL +incdir+rtl rtl/mdl_pkg.sv rtl/mdl_ras_pkg.sv rtl/mdl_mshr_issue.sv rtl/mdl_mshr_class.sv rtl/mdl_mshr_decide.sv rtl/mdl_mshr_search.sv rtl/mdl_mshr_count.sv rtl/mdl_mshr_victim.sv rtl/mdl_mshr_reserve.sv rtl/mdl_mshr_write.sv rtl/mdl_mshr.sv formal/mdl_mshr_props.sv formal/mdl_mshr_formal.sv --top mdl_mshr_formal
prep -top mdl_mshr_formal
# Each lemmas_* task proves the assertions it names and assumes only lemmas_held_before,
# that all eleven assertions of the four tasks held in the previous cycle. Each of the eleven
# is proved by one of these tasks, and none is assumed in the cycle it is checked in. The
# ports task assumes all eleven and proves the properties of the ports. The file's own
# assertions, held_entry_line and victim_within_candidates among them, sit behind the
# synthesis guard, which read_slang sets, so they are checked in simulation only.
lemmas_lines: chformal -assert -remove c:* c:*one_entry_per_line c:*one_request_per_line c:*one_read_per_line c:*ids_in_model %u %u %u %d
lemmas_entries: chformal -assert -remove c:* c:*entries_keep_parity c:*issue_register_held c:*entries_own_their_ids %u %u %d
lemmas_ids: chformal -assert -remove c:* c:*ids_match_entries %d
lemmas_search: chformal -assert -remove c:* c:*lanes_match_model c:*searches_match_file c:*id_searches_match_model %u %u %d
ports: chformal -assert -assert2assume c:* c:*one_response_per_miss* c:*reclaim_takes_open_prefetch* c:*demand_allocates_within_two* %u %u %d

[files]
rtl/ ../rtl/
formal/ ../formal/
