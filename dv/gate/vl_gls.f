+define+TB_GATE
-f rtl/vl_models.f
+incdir+dv/tb
dv/checkers/vl_axis_chk.sv
dv/checkers/vl_apb_chk.sv
dv/checkers/vl_bind_ports.sv
dv/tb/vl_tb_if.sv
dv/tb/vl_tb_pkg.sv
dv/tb/tb.sv
dv/gate/vl_tb_probe_gate.sv
