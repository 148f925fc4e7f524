# =============================================================================
# cpr_tapcell.tcl : rows and placement blockages around the SRAM macros
# =============================================================================

# Rows stop 5 um from each macro, not at its 40 um halo. The macro placer puts
# a pin edge 42 um from the next macro in places, and a channel without rows
# leaves the buffers of the SRAM outputs hundreds of microns from their pins.
set row_halo 5
cut_rows -halo_width_x $row_halo -halo_width_y $row_halo

# Soft blockages over the halo
# Global placement keeps logic out of the halo, where a channel can be reached
# only through its ends. Legalization ignores soft blockages, so the SRAM
# output buffers and the repairs can still use these rows.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set reach_x [expr {round($halo_x * $units)}]
set reach_y [expr {round($halo_y * $units)}]
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  set box [$instance getBBox]
  set blockage [odb::dbBlockage_create $block \
                  [expr {[$box xMin] - $reach_x}] [expr {[$box yMin] - $reach_y}] \
                  [expr {[$box xMax] + $reach_x}] [expr {[$box yMax] + $reach_y}]]
  $blockage setSoft
}
