[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL +incdir+rtl rtl/mdl_pkg.sv rtl/mdl_ras_pkg.sv rtl/mdl_secded_pkg.sv rtl/mdl_arb_rr.sv rtl/mdl_secded_dec.sv rtl/mdl_snp.sv formal/mdl_snp_props.sv formal/mdl_snp_formal.sv --top mdl_snp_formal
prep -top mdl_snp_formal

[files]
rtl/ ../rtl/
formal/ ../formal/
