# =============================================================================
# macros.tcl : SRAM macros placed in rows facing the logic
# =============================================================================

# The macro pins sit on the bottom edge, and the macros block Metal1 to
# Metal4. The macros are therefore set out in rows whose pin edges face a
# standard-cell channel: the lowest row is mirrored so that its pins face up,
# the row above it faces down, and so on in pairs. Two rows back to back
# need no channel between them, so every channel is reached from both sides
# and the logic never sits behind a macro. With an odd row count the top row
# faces its own channel under the core edge. ZB_MACRO_ROWS gives the number
# of rows. The macros are dealt to the rows tallest first and then by
# instance name, so the banks of one RAM stay together, and each macro is
# aligned to the pin edge of its row.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    set height [ord::dbu_to_microns [$master getHeight]]
    lappend macros [list [$inst getName] $height $inst]
  }
}
set macros [lsort -real -decreasing -index 1 [lsort -dictionary -index 0 $macros]]
set count [llength $macros]

if {$count > 0} {
  set rows 2
  if {[info exists ::env(ZB_MACRO_ROWS)] && $::env(ZB_MACRO_ROWS) ne ""} {
    set rows $::env(ZB_MACRO_ROWS)
  }
  set rows [expr {min($rows, $count)}]
  set columns [expr {int(ceil(double($count) / $rows))}]
  set rows [expr {int(ceil(double($count) / $columns))}]
  set core [$block getCoreArea]
  set core_x [ord::dbu_to_microns [$core xMin]]
  set core_y [ord::dbu_to_microns [$core yMin]]
  set core_w [ord::dbu_to_microns [$core dx]]
  set core_h [ord::dbu_to_microns [$core dy]]

  # widest macro sets the column pitch, tallest of each row its height
  set macro_w 0
  set row_h [lrepeat $rows 0]
  set index 0
  foreach entry $macros {
    set master [[lindex $entry 2] getMaster]
    set macro_w [expr {max($macro_w, [ord::dbu_to_microns [$master getWidth]])}]
    set row [expr {$index / $columns}]
    lset row_h $row [expr {max([lindex $row_h $row], [lindex $entry 1])}]
    incr index
  }
  set gap_x [expr {($core_w - $columns * $macro_w) / ($columns + 1)}]

  # one channel for every pair of rows
  set channels [expr {int(ceil($rows / 2.0))}]
  set channel_h [expr {($core_h - [tcl::mathop::+ {*}$row_h]) / $channels}]
  if {$gap_x < 0 || $channel_h < 100} {
    error "macros: $count macros in $rows rows of $columns leave columns $gap_x um and\
      channels $channel_h um apart"
  }
  puts [format "macros: %d macros in %d rows of %d, channels %.1f um, columns %.1f um apart" \
    $count $rows $columns $channel_h $gap_x]

  # bottom of each row
  set row_y {}
  set y $core_y
  for {set row 0} {$row < $rows} {incr row} {
    if {$row % 2 == 1} {
      set y [expr {$y + $channel_h}]
    }
    lappend row_y $y
    set y [expr {$y + [lindex $row_h $row]}]
  }

  set index 0
  foreach entry $macros {
    set row [expr {$index / $columns}]
    set column [expr {$index % $columns}]
    set x [expr {$core_x + $gap_x + $column * ($macro_w + $gap_x)}]
    set y [lindex $row_y $row]
    if {$row % 2 == 0} {
      set y [expr {$y + [lindex $row_h $row] - [lindex $entry 1]}]
      set orient MX
    } else {
      set orient R0
    }
    place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orient
    incr index
  }
}
