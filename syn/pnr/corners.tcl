# =============================================================================
# corners.tcl : slack per corner, area and utilization of a unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# -----------------------------------------------------------------------------
# Last stage written
# -----------------------------------------------------------------------------
set stage ""
foreach name {6_final 5_route 4_cts 3_place 2_floorplan} {
  if {[file exists $::env(RESULTS_DIR)/$name.odb]} {
    set stage $name
    break
  }
}
if {$stage eq ""} {
  puts "corners: no database in $::env(RESULTS_DIR)"
  exit 1
}
set sdc $stage.sdc
if {![file exists $::env(RESULTS_DIR)/$sdc]} {
  set sdc 1_synth.sdc
}
load_design $stage.odb $sdc

# -----------------------------------------------------------------------------
# Clear arcs
# -----------------------------------------------------------------------------
# The soft reset reaches the hard-reset registers through the clear arcs of
# the datapath registers, so these arcs are timed. The hard reset asserts
# asynchronously with every register it clears, so its paths through a
# register output are false. Its recovery and removal checks stay.
set sta_preset_clear_arcs_enabled 1
set_false_path -from [get_ports rst_ni] -through [all_registers -output_pins]

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------
# Routed stages are extracted, earlier ones estimated from placement.
if {$stage in {6_final 5_route}} {
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set parasitics extracted
} else {
  if {$stage eq "4_cts"} {
    set_propagated_clock [all_clocks]
  }
  estimate_parasitics -placement
  set parasitics placement
}

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
# A signal net with two pins or more and no wire is counted once the unit is
# routed.
set unrouted none
if {$stage in {6_final 5_route}} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
}

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
set report [open $::env(REPORTS_DIR)/zb_corners.rpt w]
puts $report "stage $stage"
puts $report "parasitics $parasitics"
foreach corner $::env(CORNERS) {
  puts $report [format "setup_ws %s %.3f" $corner [worst_slack -corner $corner -max]]
  puts $report [format "hold_ws %s %.3f" $corner [worst_slack -corner $corner -min]]
}
puts $report [format "area_um2 %.0f" [expr {[rsz::design_area] * 1e12}]]
puts $report [format "utilization %.1f" [expr {[rsz::utilization] * 100}]]
puts $report [format "instances %d" [llength [[ord::get_db_block] getInsts]]]
puts $report "unrouted $unrouted"
close $report

set paths $::env(REPORTS_DIR)/zb_corners_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    -digits 3 >> $paths
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    -digits 3 >> $paths
}
exit
