// ============================================================================
// vl_tb_probe_gate.sv : CFR hold read from the synthesized netlist
// ============================================================================

// The netlist keeps the sequencer's CFR hold in one flop of true polarity,
// which drives only the complement on QN. A renamed flop fails the build.
module vl_tb_probe_gate;
  wire probe_hold_n = tb.dut.\u_seq.u_adapt.seq_cfr_hold$_DFFE_PN0P_ .QN;

  always_comb tb.sys.cfr_hold = ~probe_hold_n;
endmodule

bind tb vl_tb_probe_gate u_tb_probe ();
