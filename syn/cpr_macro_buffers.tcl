# =============================================================================
# cpr_macro_buffers.tcl : buffer at every SRAM data output
# =============================================================================

# The SRAM outputs may drive 64 fF, less than the wire from a macro to a
# read register placed among its loads. Each used output therefore gets a
# buffer at its pin before the repairs of the placed design, and detailed
# placement moves it to the nearest row. The buffers are marked dont_touch,
# because later repairs would otherwise remove them again.
set macro_buffer_cell sg13g2_buf_4

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set buffered 0

foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  foreach iterm [$instance getITerms] {
    if {[$iterm getIoType] ne "OUTPUT" || [$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }

    # Buffer at the pin
    lassign [$iterm getAvgXY] found x y
    if {!$found} {
      error "cpr_macro_buffers.tcl: no shape for [$instance getName]/[[$iterm getMTerm] getName]"
    }
    set location [list [expr {double($x) / $units}] [expr {double($y) / $units}]]
    set buffer [insert_buffer -buffer_cell $macro_buffer_cell \
                  -net [sta::db_net_to_sta $net] \
                  -location $location -buffer_name macro_out -net_name macro_out]
    set_dont_touch $buffer
    incr buffered
  }
}

puts "Buffered $buffered SRAM outputs with $macro_buffer_cell"
