// ============================================================================
// vl_bind.sv : bind the unit checkers into the design
// ============================================================================

bind vl_pk vl_pk_chk u_pk_chk (.*);

bind vl_cpg vl_cpg_chk u_cpg_chk (.*);

bind vl_fsc vl_fsc_chk #(.NUM_CARRIERS(NUM_CARRIERS)) u_fsc_chk (.*);

bind vl_fsc_meas vl_fsc_meas_chk #(.NUM_CARRIERS(NUM_CARRIERS)) u_fsc_meas_chk (.*);

bind vl_fsc_ctl vl_fsc_ctl_chk #(.NUM_CARRIERS(NUM_CARRIERS)) u_fsc_ctl_chk (.*);

bind vl_act vl_act_chk #(
    .DPD_ORDER (DPD_ORDER),
    .DPD_MEMORY(DPD_MEMORY)
) u_act_chk (.*);

bind vl_reg vl_reg_chk #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .DPD_ORDER   (DPD_ORDER),
    .DPD_MEMORY  (DPD_MEMORY)
) u_reg_chk (.*);

bind vl_seq vl_seq_chk #(.DPD_ORDER(DPD_ORDER)) u_seq_chk (.*);

bind vl_cap vl_cap_chk #(.CAP_DEPTH(CAP_DEPTH)) u_cap_chk (.*);

bind vl_nwt vl_nwt_chk #(
    .DPD_ORDER (DPD_ORDER),
    .DPD_MEMORY(DPD_MEMORY),
    .CAP_DEPTH (CAP_DEPTH)
) u_nwt_chk (.*);

bind vl_nwt_solve vl_nwt_solve_chk #(.NUM_COLS(NUM_COLS)) u_solve_chk (.*);

bind vl_cap_corr vl_cap_corr_chk #(.IDLE_STATE(CORR_IDLE)) u_corr_chk (.*);

bind vl_ram_rows vl_ram_rows_chk #(.ADDR_W(ADDR_W)) u_rows_chk (.*);
