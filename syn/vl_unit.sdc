# ============================================================================
# vl_unit.sdc : clock and port constraints of one unit, ASAP7 units (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period 2083 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Every unit port meets a register or the logic of another unit, so each one
# takes the budget of a chip port.
set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -max 600 -clock clk $data_inputs
set_input_delay  -min 50  -clock clk $data_inputs
set_output_delay -max 600 -clock clk $data_outputs
set_output_delay -min 50  -clock clk $data_outputs

# The reset is asserted asynchronously and released through the reset
# synchronizer of the top level, so the port itself has no timed path.
set_false_path -from [get_ports rst_n]
