-f rtl/vl_top.f
-f rtl/vl_models.f
dv/unit/vl_cap_farrow_tb.sv
