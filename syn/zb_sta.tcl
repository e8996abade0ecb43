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
set net_of [dict create]
foreach cell [all_registers -cells] {
  set pins [get_pins -of_objects $cell -filter "direction == output"]
  set nets [get_nets -quiet -of_objects [lindex $pins 0]]
  if {[llength $nets] > 0} {
    set net [get_full_name [lindex $nets 0]]
    dict set net_of [get_full_name $cell] $net
    puts $names "[get_full_name $cell] $net"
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

# -----------------------------------------------------------------------------
# Paths between units
# -----------------------------------------------------------------------------
# In the flat top a register or macro belongs to the unit whose instance name
# starts its output net or cell name. The worst path to every endpoint is
# listed when it starts in another unit, so a path between units is missed
# only where a worse path inside one unit ends on the same pin. The worst
# setup and hold path ending in each unit is kept as well.
if {[info exists ::env(ZB_PARTS)]} {
  set parts $::env(ZB_PARTS)

  proc part_of {pin parts net_of} {
    if {[string first / [get_full_name $pin]] < 0} {
      return ""
    }
    set name [get_full_name [get_cells -of_objects $pin]]
    if {[dict exists $net_of $name]} {
      set name [dict get $net_of $name]
    }
    set first [lindex [split [string map {\\ ""} $name] .] 0]
    foreach part $parts {
      if {$first eq "u_$part"} {
        return [list $part $name]
      }
    }
    return ""
  }

  set boundary [open $out_dir/boundary.txt w]
  set unit_worst [dict create]
  foreach corner [dict keys $corners] {
    foreach {check delay} {setup max hold min} {
      set path_ends [find_timing_paths -path_delay $delay -scenes $corner -to $endpoints \
        -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
      foreach path_end $path_ends {
        set start [part_of [get_property $path_end startpoint] $parts $net_of]
        set end [part_of [get_property $path_end endpoint] $parts $net_of]
        set slack [sta::time_sta_ui [$path_end slack]]

        # worst path into each unit
        if {[llength $end] == 2} {
          set key [list $corner $check [lindex $end 0]]
          if {![dict exists $unit_worst $key] || $slack < [lindex [dict get $unit_worst $key] 0]} {
            set start_name [expr {[llength $start] == 2 ? [lindex $start 1] :
              [get_full_name [get_property $path_end startpoint]]}]
            dict set unit_worst $key [list $slack $start_name [lindex $end 1]]
          }
        }

        if {$check eq "setup" && [llength $start] == 2 && [llength $end] == 2
            && [lindex $start 0] ne [lindex $end 0]} {
          puts $boundary [format "%-5s %-12s %-12s %9.3f %s %s" $corner [lindex $start 0] \
            [lindex $end 0] $slack [lindex $start 1] [lindex $end 1]]
        }
      }
    }
  }
  close $boundary

  set units [open $out_dir/units.txt w]
  dict for {key worst} $unit_worst {
    lassign $key corner check part
    lassign $worst slack start_name end_name
    puts $units [format "%-5s %-5s %-12s %9.3f %s %s" $corner $check $part $slack \
      $start_name $end_name]
  }
  close $units
}

# -----------------------------------------------------------------------------
# Soft reset into the hard-reset registers
# -----------------------------------------------------------------------------
# CTRL.SOFT_RST clears the datapath registers one clock after its write, and
# the hard-reset registers take data from them, so these paths are timed
# through the clear arcs. They start at the soft reset register of the top, or
# at the dp_rst_ni port of a unit. A register is on the hard reset when its
# clear pin lies in the fanout of rst_ni and not in that of the soft reset.
# Clear arcs are timed here only. Elsewhere they would add the asynchronous
# assertion of the hard reset, and the clear of registers that the same reset
# clears or that hold no state (their clear pin tied off).
set soft_starts [get_ports -quiet dp_rst_ni]
set soft_outputs $soft_starts
dict for {cell net} $net_of {
  if {[regexp {(^|[.])soft_rst(_q|_o)?$} $net]} {
    lappend soft_starts [get_cells $cell]
    lappend soft_outputs {*}[get_pins -of_objects [get_cells $cell] -filter "direction == output"]
  }
}
if {[llength $soft_starts] > 0} {
  set clear_pins {}
  set datapath [dict create]
  foreach pin [get_fanout -from $soft_outputs -endpoints_only -flat] {
    if {[dict exists $async_pins $pin]} {
      lappend clear_pins $pin
      dict set datapath $pin 1
    }
  }
  set hard_cells [dict create]
  foreach pin [get_fanout -from [get_ports rst_ni] -endpoints_only -flat] {
    if {[dict exists $async_pins $pin] && ![dict exists $datapath $pin]} {
      set name [get_full_name $pin]
      dict set hard_cells [string range $name 0 [expr {[string last / $name] - 1}]] 1
    }
  }
  set hard_ends {}
  foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    if {![dict exists $async_pins $pin]
        && [dict exists $hard_cells [string range $name 0 [expr {[string last / $name] - 1}]]]} {
      lappend hard_ends $pin
    }
  }

  set sta_preset_clear_arcs_enabled 1
  set soft_report $out_dir/soft_reset.rpt
  file delete -force $soft_report
  set soft_summary [open $out_dir/soft_reset.txt w]
  foreach corner [dict keys $corners] {
    foreach {check delay} {setup max hold min} {
      set path_ends [find_timing_paths -path_delay $delay -scenes $corner -from $soft_starts \
        -through $clear_pins -to $hard_ends -group_path_count 100000 -endpoint_path_count 1 \
        -sort_by_slack]
      if {[llength $path_ends] == 0} {
        error "no soft reset $check path found at the $corner corner"
      }
      set slack [[lindex $path_ends 0] slack]
      puts $soft_summary [format "%-5s %-5s %9.3f %6d" $corner $check [sta::time_sta_ui $slack] \
        [llength $path_ends]]
      report_checks -path_delay $delay -scenes $corner -from $soft_starts -through $clear_pins \
        -to $hard_ends -group_path_count 3 -endpoint_path_count 1 -sort_by_slack \
        -fields {slew capacitance fanout} -digits 3 >> $soft_report
    }
  }
  close $soft_summary
}
