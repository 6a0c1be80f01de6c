-f rtl/vl_models.f
dv/checkers/vl_axis_chk.sv
dv/checkers/vl_apb_chk.sv
dv/checkers/vl_bind_ports.sv
dv/gate/vl_xstart_tb.sv
