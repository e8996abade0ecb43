# =============================================================================
# macros.tcl : SRAM macros placed in a regular array
# =============================================================================

# The macros are set out by instance name in rows over the core, with equal
# channels between them and at the core edge. The banks of one unit are
# alike, so a regular array routes as well as a searched placement and is
# found at once.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]

if {$count > 0} {
  set core [$block getCoreArea]
  set core_x [ord::dbu_to_microns [$core xMin]]
  set core_y [ord::dbu_to_microns [$core yMin]]
  set core_w [ord::dbu_to_microns [$core dx]]
  set core_h [ord::dbu_to_microns [$core dy]]

  # widest macro sets the column pitch, tallest the row pitch
  set macro_w 0
  set macro_h 0
  foreach entry $macros {
    set master [[lindex $entry 1] getMaster]
    set macro_w [expr {max($macro_w, [ord::dbu_to_microns [$master getWidth]])}]
    set macro_h [expr {max($macro_h, [ord::dbu_to_microns [$master getHeight]])}]
  }
  set columns [expr {max(1, min($count, int(floor($core_w / $macro_w))))}]
  set rows [expr {int(ceil(double($count) / $columns))}]
  set gap_x [expr {($core_w - $columns * $macro_w) / ($columns + 1)}]
  set gap_y [expr {($core_h - $rows * $macro_h) / ($rows + 1)}]
  if {$gap_x < 0 || $gap_y < 0} {
    error "macros: $count macros of $macro_w x $macro_h um do not fit the core"
  }

  set index 0
  foreach entry $macros {
    set column [expr {$index % $columns}]
    set row [expr {$index / $columns}]
    set x [expr {$core_x + $gap_x + $column * ($macro_w + $gap_x)}]
    set y [expr {$core_y + $gap_y + $row * ($macro_h + $gap_y)}]
    place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0
    incr index
  }
}
