-f rtl/vl_top.f
-f rtl/vl_models.f
+incdir+dv/tb
+incdir+dv/unit
dv/unit/vl_cap_farrow_tb.sv
