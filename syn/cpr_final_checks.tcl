# =============================================================================
# cpr_final_checks.tcl : per-corner worst paths, limits and unrouted nets
# =============================================================================

set report [file join $::env(REPORTS_DIR) 6_corner_checks.rpt]
set limits_report [file join $::env(REPORTS_DIR) 6_limit_violations.rpt]
set channel [open $report w]
close $channel
set channel [open $limits_report w]
close $channel

proc append_line {path text} {
  set channel [open $path a]
  puts $channel $text
  close $channel
}

# Worst setup and hold path of each corner
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check delay} {setup max hold min} {
    append_line $report "corner $name $check"
    report_checks -path_delay $delay -corner $name -format summary -digits 3 >> $report
  }
}

# Clock tree and the port reference register
# The port delays of the layout constraints are taken from the clock at this
# pin, shown as min:max arrival of each edge.
set reference [get_pins -filter "is_register_clock" \
                 -of_objects [get_fanin -to [get_ports irq] -startpoints_only -only_cells -flat]]
foreach corner [sta::corners] {
  set name [$corner name]
  append_line $report "corner $name reference [get_full_name $reference]"
  report_arrival -scene $name $reference >> $report
  append_line $report "corner $name clock latency"
  report_clock_latency -scenes $name >> $report
}

# Slew, capacitance and fanout limits
# The sta counts of violations cover every corner at once, so each corner's
# violators are listed and counted here.
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {kind option} {slew -max_slew capacitance -max_capacitance fanout -max_fanout} {
    sta::redirect_string_begin
    report_check_types $option -violators -scenes $name -digits 3
    set text [sta::redirect_string_end]
    set violations [regexp -all -line {\(VIOLATED\)\s*$} $text]
    append_line $limits_report "corner $name max $kind"
    append_line $limits_report $text
    append_line $report "corner $name max $kind violations $violations"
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
append_line $report "unrouted nets $unrouted"
