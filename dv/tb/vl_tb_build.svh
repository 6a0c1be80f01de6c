// ============================================================================
// vl_tb_build.svh : default build of the testbenches
// ============================================================================

`ifndef TB_NUM_CARRIERS
`define TB_NUM_CARRIERS 8
`endif
`ifndef TB_DPD_ORDER
`define TB_DPD_ORDER 7
`endif
`ifndef TB_DPD_MEMORY
`define TB_DPD_MEMORY 4
`endif
`ifndef TB_CAP_DEPTH
`define TB_CAP_DEPTH 4096
`endif
