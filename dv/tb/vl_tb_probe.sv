// ============================================================================
// vl_tb_probe.sv : sequencer CFR hold copied out for the trace
// ============================================================================
module vl_tb_probe (
    input logic seq_cfr_hold
);
  always_comb tb.sys.cfr_hold = seq_cfr_hold;
endmodule

bind vl_seq vl_tb_probe u_tb_probe (.seq_cfr_hold(seq_cfr_hold));
