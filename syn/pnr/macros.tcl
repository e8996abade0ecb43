# =============================================================================
# macros.tcl : SRAM macros placed in rows facing the logic
# =============================================================================

# The macro pins sit on the bottom edge, and the macros block Metal1 to
# Metal4. The macros are therefore set out in rows whose pin edges face a
# standard-cell channel: the lowest row is mirrored so that its pins face up,
# the row above it faces down, and so on in pairs. Two rows back to back
# need no channel between them, so every channel is reached from both sides
# and the logic never sits behind a macro. ZB_MACRO_ROWS gives the number of
# rows (even), and the macros are dealt to the rows by instance name.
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
  set rows 2
  if {[info exists ::env(ZB_MACRO_ROWS)]} {
    set rows $::env(ZB_MACRO_ROWS)
  }
  set rows [expr {min($rows, $count)}]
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
  set columns [expr {int(ceil(double($count) / $rows))}]
  set gap_x [expr {($core_w - $columns * $macro_w) / ($columns + 1)}]

  # rows in back-to-back pairs, one channel between facing rows
  set pairs [expr {int(ceil($rows / 2.0))}]
  set channels [expr {max(1, $rows - $pairs)}]
  set channel_h [expr {($core_h - $rows * $macro_h) / $channels}]
  if {$gap_x < 0 || $channel_h < 2 * $macro_h / 10.0} {
    error "macros: $count macros of $macro_w x $macro_h um in $rows rows do not fit the core"
  }

  set index 0
  foreach entry $macros {
    set row [expr {$index / $columns}]
    set column [expr {$index % $columns}]
    set x [expr {$core_x + $gap_x + $column * ($macro_w + $gap_x)}]
    if {$row % 2 == 0} {
      set y [expr {$core_y + ($row / 2) * (2 * $macro_h + $channel_h)}]
      set orient MX
    } else {
      set y [expr {$core_y + (($row - 1) / 2) * (2 * $macro_h + $channel_h) + $macro_h + $channel_h}]
      set orient R0
    }
    place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orient
    incr index
  }
}
