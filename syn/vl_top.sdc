# ============================================================================
# vl_top.sdc : clock and port constraints, ASAP7 units (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period 2083 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Design rules
# ----------------------------------------------------------------------------
# Operand registers of the 16x16 products each feed a multiplier array, so
# synthesis buffers any net past 16 loads rather than leaving it to layout.
set_max_fanout 16 [current_design]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
set data_inputs [list s_axis_tvalid s_axis_tdata* adc_valid adc_i* adc_q* \
                     psel penable pwrite paddr* pwdata* pstrb* pprot*]
set data_outputs [list s_axis_tready dac_valid dac_i* dac_q* \
                      pready prdata* pslverr irq]

set_input_delay  -max 600 -clock clk [get_ports $data_inputs]
set_input_delay  -min 50  -clock clk [get_ports $data_inputs]
set_output_delay -max 600 -clock clk [get_ports $data_outputs]
set_output_delay -min 50  -clock clk [get_ports $data_outputs]

# The chip reset is asserted asynchronously and released through the reset
# synchronizer, so the pin itself has no timed path. The release from the
# synchronizer is timed like any register output.
set_false_path -from [get_ports rst_n]
