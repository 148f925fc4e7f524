# =============================================================================
# cpr_power.tcl : routed power at both corners from recorded activity
# =============================================================================

foreach name {POWER_ODB POWER_SDC POWER_SPEF POWER_ACTIVITY POWER_REPORT
              SLOW_LIB_FILES FAST_LIB_FILES} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "cpr_power.tcl: $name is not set"
  }
}

# Units of the block, by the start of their instance names
# Cells that the flow adds take the name of the unit they serve, and the
# clock tree and the top level make up the rest. POWER_UNITS replaces the
# router's list for another block.
set units {
  cpr_ingress  {u_core.g_port[0].u_ingress/ u_core.g_port[1].u_ingress/
                u_core.g_port[2].u_ingress/ u_core.g_port[3].u_ingress/}
  cpr_remap    {u_core.u_remap/}
  cpr_stream   {u_core.u_stream/}
  cpr_buffer   {u_core.u_buffer/}
  cpr_egress   {u_core.g_port[0].u_egress/ u_core.g_port[1].u_egress/
                u_core.g_port[2].u_egress/ u_core.g_port[3].u_egress/}
  cpr_ctrl     {u_core.u_ctrl/}
}
if {[info exists ::env(POWER_UNITS)] && $::env(POWER_UNITS) ne ""} {
  set units $::env(POWER_UNITS)
}

# Design
define_corners slow fast
foreach file $::env(SLOW_LIB_FILES) {
  read_liberty -corner slow $file
}
foreach file $::env(FAST_LIB_FILES) {
  read_liberty -corner fast $file
}
read_db $::env(POWER_ODB)
read_sdc $::env(POWER_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(POWER_SPEF)

# Activity
# The activity reader takes only pins of cells in their own scopes, and
# splits names at the '/' that the flat layout keeps from the netlist. The
# recorded activity of each net is therefore set on its driver here.
set block [ord::get_db_block]
set clock [get_name [lindex [all_clocks] 0]]
set channel [open $::env(POWER_ACTIVITY) r]
set annotated 0
set missing 0
while {[gets $channel line] >= 0} {
  if {[string index $line 0] eq "#"} {
    continue
  }
  lassign $line name toggles duty
  set net [$block findNet $name]
  if {$net eq "NULL"} {
    # Brackets inside a name, as against a bus index, are kept escaped
    set net [$block findNet [string map {[ \\[ ] \\]} $name]]
  }
  if {$net eq "NULL"} {
    if {[incr missing] <= 10} {
      puts "No net $name"
    }
    continue
  }
  set driver {}
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      lappend driver [sta::db_to_sta_pin $iterm]
    }
  }
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      lappend driver [get_ports [$bterm getName]]
    }
  }
  if {[llength $driver] != 1} {
    incr missing
    continue
  }
  set_power_activity -pins $driver -activity $toggles -duty $duty -clock $clock
  incr annotated
}
close $channel
puts "Activity set on $annotated nets, $missing nets of the record not found"
report_activity_annotation

# Power of each corner and unit
set channel [open $::env(POWER_REPORT) w]
puts $channel [format "%-8s %-16s %12s %12s %12s %12s" \
                 corner unit internal switching leakage total]
foreach corner {slow fast} {
  report_power -scene $corner

  foreach unit [dict keys $units] {
    dict set sums $unit {0.0 0.0 0.0 0.0}
  }
  dict set sums other {0.0 0.0 0.0 0.0}
  set scene [sta::find_scene $corner]
  foreach instance [get_cells *] {
    set name [string map {\\ {}} [get_full_name $instance]]
    set owner other
    dict for {unit prefixes} $units {
      foreach prefix $prefixes {
        if {[string equal -length [string length $prefix] $prefix $name]} {
          set owner $unit
          break
        }
      }
      if {$owner ne "other"} {
        break
      }
    }
    set power [sta::instance_power $instance $scene]
    set sum {}
    foreach old [dict get $sums $owner] value [lrange $power 0 3] {
      lappend sum [expr {$old + $value}]
    }
    dict set sums $owner $sum
  }

  set total {0.0 0.0 0.0 0.0}
  dict for {unit sum} $sums {
    lassign $sum internal switching leakage all
    puts $channel [format "%-8s %-16s %12.6e %12.6e %12.6e %12.6e" \
                     $corner $unit $internal $switching $leakage $all]
    set next {}
    foreach old $total value $sum {
      lappend next [expr {$old + $value}]
    }
    set total $next
  }
  lassign $total internal switching leakage all
  puts $channel [format "%-8s %-16s %12.6e %12.6e %12.6e %12.6e" \
                   $corner total $internal $switching $leakage $all]
}
close $channel
