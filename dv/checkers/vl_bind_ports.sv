// ============================================================================
// vl_bind_ports.sv : bind the port checkers to the top level
// ============================================================================

bind vl_top vl_axis_chk u_axis_chk (.*);

bind vl_top vl_apb_chk u_apb_chk (.*);
