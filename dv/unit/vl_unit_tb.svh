// ============================================================================
// vl_unit_tb.svh : clock and result lines of the unit testbenches
// ============================================================================
// Included inside the module body of a unit testbench.

// ---------------------------------------------------------------------------
// Clock
// ---------------------------------------------------------------------------
// The two halves of the 480 MHz clock add up to 2.083 ns
localparam realtime CLK_LOW  = 1.041ns;
localparam realtime CLK_HIGH = 1.042ns;

logic clk = 1'b0;

always begin
  #CLK_LOW clk = 1'b1;
  #CLK_HIGH clk = 1'b0;
end

// ---------------------------------------------------------------------------
// Result lines
// ---------------------------------------------------------------------------
// One line per check, TEST name PASS or TEST name FAIL, as make test-unit
// counts them
function automatic void tb_result(string name, bit ok, string detail);
  if (ok) begin
    $display("TEST %s PASS", name);
  end else begin
    $error("%s: %s", name, detail);
    $display("TEST %s FAIL", name);
  end
endfunction
