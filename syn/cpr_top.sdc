# =============================================================================
# cpr_top.sdc : 64 MHz clock and port budgets
# =============================================================================

set clock_period      15.625
set clock_uncertainty 0.30
set input_delay_max   4.50
set input_delay_min   0.50
set output_delay_max  4.50
set output_delay_min  0.00
set input_transition  0.20
set output_load       0.010

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

set data_inputs  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk $data_outputs
set_output_delay -min $output_delay_min -clock clk $data_outputs
set_input_transition $input_transition [all_inputs]
set_load $output_load $data_outputs

# Reset is synchronised outside the block and timed like any other input. A
# false path here would also cover every enable that reset forces, and an
# enable on an untimed path keeps its multiplexer instead of a clock gate.
# Its buffer tree is left to layout.
set_input_delay -max $input_delay_max -clock clk [get_ports rst_n]
set_input_delay -min $input_delay_min -clock clk [get_ports rst_n]
