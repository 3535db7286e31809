-F ../../rtl/mdl_l1d.f
-F mdl_tb_only.f
