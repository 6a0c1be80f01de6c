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
# takes the budget of a chip port. The reset is among them, because the top
# level's reset synchronizer releases it on clk, and its delays time the
# recovery and removal checks of the reset flops.
set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -max 600 -clock clk $data_inputs
set_input_delay  -min 50  -clock clk $data_inputs
set_output_delay -max 600 -clock clk $data_outputs
set_output_delay -min 50  -clock clk $data_outputs
