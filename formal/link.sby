[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL +incdir+rtl rtl/mdl_pkg.sv rtl/mdl_fill_pkg.sv rtl/mdl_fifo.sv rtl/mdl_link_ids.sv rtl/mdl_link.sv formal/mdl_link_props.sv formal/mdl_link_ids_props.sv formal/mdl_link_formal.sv --top mdl_link_formal
prep -top mdl_link_formal

[files]
rtl/ ../rtl/
formal/ ../formal/
