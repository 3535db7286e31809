-F ../../rtl/mdl_l1d.f
-F mdl_tb_only.f
mdl_tb_cover_fill.sv
mdl_tb_cover_lanes.sv
