# =============================================================================
# zb_sta.tcl : fanout repair and timing at slow and fast corners
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
set top      $::env(ZB_TOP)
set out_dir  $::env(ZB_OUT)
set sdc      $::env(ZB_SDC)
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set lib_ref  $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corners  {
  slow {sg13g2_stdcell_slow_1p08V_125C slow_1p08V_125C}
  fast {sg13g2_stdcell_fast_1p32V_m40C fast_1p32V_m55C}
}

# -----------------------------------------------------------------------------
# Libraries and netlist
# -----------------------------------------------------------------------------
read_lef $lib_ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $lib_ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $lib_ref/sg13g2_sram/lef/RM_IHPSG13_*.lef]] {
  read_lef $lef
}
define_corners {*}[dict keys $corners]
dict for {corner names} $corners {
  lassign $names std_name sram_suffix
  read_liberty -corner $corner $lib_ref/sg13g2_stdcell/lib/$std_name.lib
  foreach lib [lsort [glob $lib_ref/sg13g2_sram/lib/RM_IHPSG13_*_$sram_suffix.lib]] {
    read_liberty -corner $corner $lib
  }
}
read_verilog $out_dir/netlist.v
link_design $top
read_sdc $sdc

# -----------------------------------------------------------------------------
# Fanout repair
# -----------------------------------------------------------------------------
# Synthesis leaves wide selects and enables on one driver. They are buffered
# by gain before placement, without wire parasitics, so that the slack
# reflects logic depth rather than one unbuffered net.
set_dont_use $dont_use
repair_design -pre_placement
report_design_area > $out_dir/area.txt

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Only data pins are timed because the reset nets are not buffered before
# placement. Recovery and removal are checked after layout.
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
set async_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_pins $pin 1
}
set endpoints [all_outputs]
foreach pin [all_registers -data_pins] {
  if {![dict exists $async_pins $pin]} {
    lappend endpoints $pin
  }
}
if {[llength $macros] > 0} {
  set endpoints [concat $endpoints [get_pins -of_objects $macros -filter "direction == input"]]
}

# Register instances are auto-named, so the report script names each one
# after the net on its output.
set names [open $out_dir/registers.txt w]
foreach cell [all_registers -cells] {
  set pins [get_pins -of_objects $cell -filter "direction == output"]
  set nets [get_nets -quiet -of_objects [lindex $pins 0]]
  if {[llength $nets] > 0} {
    puts $names "[get_full_name $cell] [get_full_name [lindex $nets 0]]"
  }
}
close $names

set report $out_dir/sta.rpt
file delete -force $report
set summary [open $out_dir/slack.txt w]
foreach corner [dict keys $corners] {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -path_delay $delay -scenes $corner -to $endpoints \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      error "no $check path found at the $corner corner"
    }
    set slack [[lindex $path_ends 0] slack]
    puts $summary [format "%-5s %-5s %9.3f" $corner $check [sta::time_sta_ui $slack]]
    report_checks -path_delay $delay -scenes $corner -to $endpoints \
      -group_path_count 20 -endpoint_path_count 1 -sort_by_slack \
      -fields {slew capacitance fanout} -digits 3 >> $report
  }
}
close $summary
