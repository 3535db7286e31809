+incdir+../rtl
mdl_mshr_props.sv
mdl_link_props.sv
mdl_link_ids_props.sv
mdl_wb_props.sv
mdl_snp_props.sv
mdl_arr_props.sv
mdl_l1d_props.sv
mdl_props_bind.sv
