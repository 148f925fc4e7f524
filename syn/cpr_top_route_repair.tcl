# =============================================================================
# cpr_top_route_repair.tcl : SRAM input buffers on the final global routes
# =============================================================================

source [file join [file dirname [info script]] cpr_route_repair.tcl]

# A few write-data nets of the buffer banks cross the congested macro channels
# from multiplexers far from their SRAM, and no resizing of the driver brings
# the slew at the macro pin under its limit. Each SRAM input whose estimated
# slew exceeds four fifths of the 0.595 ns limit of the macro data inputs at
# the slow corner therefore gets a buffer at its pin, which leaves the long
# wire to the buffer input. The fifth in hand is the margin of the design
# repairs, because detailed routes come out slower than the estimate.
set macro_input_buffer_cell sg13g2_buf_4
set macro_input_slew_limit  [expr {0.8 * 0.595}]

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]

# Macro inputs over the limit
estimate_parasitics -global_routing
set slow_pins {}
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  foreach iterm [$instance getITerms] {
    if {[$iterm getIoType] ne "INPUT" || [$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    if {[$iterm getNet] eq "NULL"} {
      continue
    }
    set pin [sta::find_pin "[$instance getName]/[[$iterm getMTerm] getName]"]
    if {[get_property $pin slew_max] > $macro_input_slew_limit} {
      lappend slow_pins [list $iterm $pin]
    }
  }
}

# Buffer at each pin
global_route -start_incremental
foreach entry $slow_pins {
  lassign $entry iterm pin
  lassign [$iterm getAvgXY] found x y
  if {!$found} {
    error "cpr_top_route_repair.tcl: no shape for [get_full_name $pin]"
  }
  set location [list [expr {double($x) / $units}] [expr {double($y) / $units}]]
  puts "Buffering [get_full_name $pin] at [format %.3f [get_property $pin slew_max]] ns"
  set buffer [insert_buffer -buffer_cell $macro_input_buffer_cell \
                -load_pins $pin -location $location \
                -buffer_name macro_in -net_name macro_in]
  set_dont_touch $buffer
}
detailed_placement
global_route -end_incremental \
  -congestion_report_file [file join $::env(REPORTS_DIR) congestion_post_macro_inputs.rpt]

estimate_parasitics -global_routing
puts "Buffered [llength $slow_pins] SRAM inputs: [sta::max_slew_violation_count] slew and\
      [sta::max_capacitance_violation_count] capacitance violations remain"
write_guides [file join $::env(RESULTS_DIR) route.guide]
