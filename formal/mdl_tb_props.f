-F ../dv/tb/mdl_tb.f
-F mdl_props.f
