# =============================================================================
# cpr_route_repair.tcl : limit repair on the final global routes
# =============================================================================

# The flow repairs slew and capacitance before its hold repair, and the
# incremental routes after both detour nets around the congested macro
# channels, which leaves some drivers over their limits. The repair is
# therefore run again on the final global routes, and the guides for detailed
# routing are written anew.
set repair_rounds 3

for {set round 1} {$round <= $repair_rounds} {incr round} {
  estimate_parasitics -global_routing
  set slew_violations [sta::max_slew_violation_count]
  set capacitance_violations [sta::max_capacitance_violation_count]
  puts "Limit repair round $round: $slew_violations slew and $capacitance_violations capacitance violations"
  if {$slew_violations == 0 && $capacitance_violations == 0} {
    break
  }

  global_route -start_incremental
  repair_design_helper
  detailed_placement
  global_route -end_incremental \
    -congestion_report_file [file join $::env(REPORTS_DIR) congestion_post_limit_repair.rpt]
}

estimate_parasitics -global_routing
puts "Limit repair done: [sta::max_slew_violation_count] slew and\
      [sta::max_capacitance_violation_count] capacitance violations"
write_guides [file join $::env(RESULTS_DIR) route.guide]
