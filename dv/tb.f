-f rtl/vl_top.f
-f rtl/vl_models.f
+incdir+dv/tb
dv/checkers/vl_axis_chk.sv
dv/checkers/vl_apb_chk.sv
dv/checkers/vl_pk_chk.sv
dv/checkers/vl_cpg_chk.sv
dv/checkers/vl_fsc_chk.sv
dv/checkers/vl_fsc_meas_chk.sv
dv/checkers/vl_fsc_ctl_chk.sv
dv/checkers/vl_act_chk.sv
dv/checkers/vl_reg_chk.sv
dv/checkers/vl_seq_chk.sv
dv/checkers/vl_cap_chk.sv
dv/checkers/vl_nwt_chk.sv
dv/checkers/vl_nwt_solve_chk.sv
dv/checkers/vl_cap_corr_chk.sv
dv/checkers/vl_ram_rows_chk.sv
dv/checkers/vl_bind.sv
dv/checkers/vl_bind_ports.sv
dv/tb/vl_tb_if.sv
dv/tb/vl_tb_pkg.sv
dv/tb/tb.sv
dv/tb/vl_tb_probe.sv
