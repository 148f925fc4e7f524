# =============================================================================
# cpr_final_checks.tcl : per-corner worst paths and unrouted nets
# =============================================================================

set report [file join $::env(REPORTS_DIR) 6_corner_checks.rpt]
set channel [open $report w]
close $channel

# Worst setup and hold path of each corner
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check delay} {setup max hold min} {
    set channel [open $report a]
    puts $channel "corner $name $check"
    close $channel
    report_checks -path_delay $delay -corner $name -format summary -digits 3 >> $report
  }
}

# Signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $report a]
puts $channel "unrouted nets $unrouted"
close $channel
