// ============================================================================
// vl_tb_probe_gate.sv : CFR hold read from the synthesized netlist
// ============================================================================

// Synthesis keeps top_cfr_hold by name and in true polarity, so the probe
// names no generated flop instance.
module vl_tb_probe_gate;
  always_comb tb.sys.cfr_hold = tb.dut.top_cfr_hold;
endmodule

bind tb vl_tb_probe_gate u_tb_probe ();
