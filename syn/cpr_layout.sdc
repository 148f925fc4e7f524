# =============================================================================
# cpr_layout.sdc : 64 MHz clock and port budgets for layout
# =============================================================================

set clock_period       15.625
set setup_uncertainty  0.30
set hold_uncertainty   0.05
set input_delay_max    4.50
set input_delay_min    0.50
set output_delay_max   4.50
set output_delay_min   0.00
set input_transition   0.20
set output_load        0.010

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# Ports
# The reset input is timed like any other input, because the reset is
# synchronous and its buffer tree is built in layout.
set inputs  [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]

set_input_delay  -max $input_delay_max  -clock clk $inputs
set_input_delay  -min $input_delay_min  -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk $outputs
set_output_delay -min $output_delay_min -clock clk $outputs
set_input_transition $input_transition [all_inputs]
set_load $output_load $outputs
