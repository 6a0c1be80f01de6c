// ============================================================================
// vl_tb_pkg.sv : testbench classes, register map and tests
// ============================================================================

package vl_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  `include "vl_tb_regs.svh"
  `include "vl_tb_util.svh"
  `include "vl_tb_modulator.svh"
  `include "vl_tb_axis_source.svh"
  `include "vl_tb_apb_master.svh"
  `include "vl_tb_dac_monitor.svh"
  `include "vl_tb_env.svh"
  `include "vl_tb_tests.svh"
endpackage
