# =============================================================================
# pdn_check.tcl : every SRAM macro joined to both supplies
# =============================================================================

# The flow does not check the supply connections of the macros, so each
# macro must hold a via of each supply from Metal4 up to the Metal5 stripes,
# or the floorplan stops.
set block [ord::get_db_block]

# Metal4 vias of each supply
foreach name {VDD VSS} {
  set vias($name) {}
  foreach swire [[$block findNet $name] getSWires] {
    foreach shape [$swire getWires] {
      if {![$shape isVia]} {
        continue
      }
      set via [$shape getTechVia]
      if {$via eq "NULL"} {
        set via [$shape getBlockVia]
      }
      if {[[$via getBottomLayer] getName] eq "Metal4"} {
        lappend vias($name) [list [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]]
      }
    }
  }
}

# macros without one
set checked 0
set missing 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  incr checked
  set box [$inst getBBox]
  foreach name {VDD VSS} {
    set found 0
    foreach via $vias($name) {
      lassign $via x0 y0 x1 y1
      if {$x0 >= [$box xMin] && $x1 <= [$box xMax] && $y0 >= [$box yMin] && $y1 <= [$box yMax]} {
        set found 1
        break
      }
    }
    if {!$found} {
      puts "pdn check: [$inst getName] has no $name via from Metal4 to Metal5"
      incr missing
    }
  }
}
puts "pdn check: $checked macros, $missing supply connections missing"
if {$missing > 0} {
  error "pdn check: $missing macro supply connections missing"
}
