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

# Neighbours
# The ports face flip-flops of the neighbouring blocks, clocked from the same
# tree with the insertion delay of this block's own registers. Port delays are
# therefore taken from the clock at a register pin of the block, which follows
# the tree at each corner once it is built and is ideal before. A virtual
# clock would carry one latency for both corners, although the tree is much
# faster at the fast corner. The reference is the register that drives irq,
# an ungated register of the control unit.
set neighbour_register    [get_fanin -to [get_ports irq] -startpoints_only -only_cells -flat]
set neighbour_clock_pin   [get_pins -of_objects $neighbour_register -filter "is_register_clock"]
if {[llength $neighbour_clock_pin] != 1} {
  error "cpr_layout.sdc: expected one register behind irq, found [llength $neighbour_clock_pin]"
}

# Ports
# The reset input is timed like any other input, because the reset is
# synchronous and its buffer tree is built in layout.
set inputs  [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]

set_input_delay  -max $input_delay_max  -clock clk -reference_pin $neighbour_clock_pin $inputs
set_input_delay  -min $input_delay_min  -clock clk -reference_pin $neighbour_clock_pin $inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $neighbour_clock_pin $outputs
set_output_delay -min $output_delay_min -clock clk -reference_pin $neighbour_clock_pin $outputs
set_input_transition $input_transition [all_inputs]
set_load $output_load $outputs
