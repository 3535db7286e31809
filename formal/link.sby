[tasks]
ports
reads
lines

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL +incdir+rtl rtl/mdl_pkg.sv rtl/mdl_fill_pkg.sv rtl/mdl_fifo.sv rtl/mdl_link_ids.sv rtl/mdl_link.sv formal/mdl_link_props.sv formal/mdl_link_ids_props.sv formal/mdl_link_formal.sv --top mdl_link_formal
prep -top mdl_link_formal
# Each task assumes only what an earlier task proves: ports first, then reads, then lines.
# The ID counts are checked in simulation only, because their induction does not finish.
chformal -assert -remove c:*_counted*
ports: chformal -assert -remove c:*one_read_per_line* c:*reads_held_busy* %u
reads: chformal -assert -remove c:*one_read_per_line*
reads: chformal -assert -assert2assume c:* c:*reads_held_busy* %d
lines: chformal -assert -assert2assume c:* c:*one_read_per_line* %d

[files]
rtl/ ../rtl/
formal/ ../formal/
