[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL +incdir+rtl rtl/mdl_pkg.sv rtl/mdl_secded_pkg.sv rtl/mdl_arb_rr.sv rtl/mdl_secded_dec.sv rtl/mdl_victim.sv rtl/mdl_wb.sv formal/mdl_wb_props.sv formal/mdl_wb_formal.sv --top mdl_wb_formal
prep -top mdl_wb_formal

[files]
rtl/ ../rtl/
formal/ ../formal/
