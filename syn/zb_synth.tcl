# =============================================================================
# zb_synth.tcl : Yosys synthesis of one top to SG13G2 cells
# =============================================================================

yosys -import

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
set top      $::env(ZB_TOP)
set flist    $::env(ZB_FLIST)
set out_dir  $::env(ZB_OUT)
set period   $::env(ZB_PERIOD_PS)
set part     [expr {[info exists ::env(ZB_PART)] ? $::env(ZB_PART) : ""}]
set lib_ref  $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set std_lib  $lib_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set script_dir [file dirname [file normalize [info script]]]

set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# -----------------------------------------------------------------------------
# Read design, macros as black boxes
# -----------------------------------------------------------------------------
foreach lib [lsort [glob $lib_ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]] {
  read_liberty -lib $lib
}
read_liberty -lib $std_lib
if {$part eq ""} {
  read_slang -DSYNTHESIS -DZB_SG13G2_MACROS -f $flist {*}$::env(ZB_MACRO_FILES) --top $top
  hierarchy -check -top $top
} else {
  read_slang --keep-hierarchy -DSYNTHESIS -DZB_SG13G2_MACROS -f $flist \
    {*}$::env(ZB_MACRO_FILES) --top $top
  hierarchy -check -top $top
  tee -q -o $out_dir/modules.txt ls
}

# -----------------------------------------------------------------------------
# Submodule runs
# -----------------------------------------------------------------------------
# With ZB_PART set, the unit is read with its hierarchy and only the named
# first-level instance is synthesized, or with "top" only the logic of the unit
# itself, its submodules as black boxes. Each part is mapped alone, so the
# parts add up to slightly more than the flat unit.
if {$part ne ""} {
  set children [dict create]
  foreach line [split [read [open $out_dir/modules.txt]] \n] {
    set name [string trim $line]
    if {[regexp "^\\S+\\$[string map {. \\.} $top]\\.(\\w+)\$" $name -> instance]} {
      dict set children $instance $name
    }
  }
  set parts [open $out_dir/parts.txt w]
  puts $parts [join [dict keys $children] \n]
  close $parts
  if {$part eq "top"} {
    foreach name [dict values $children] {
      blackbox $name
    }
  } else {
    set top [dict get $children $part]
    hierarchy -top $top
  }
}

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
synth -top $top -flatten -noabc
tee -q -o $out_dir/generic.txt stat

# -----------------------------------------------------------------------------
# Technology mapping
# -----------------------------------------------------------------------------
dfflibmap -liberty $std_lib {*}$dont_use_args
abc -liberty $std_lib -D $period -script $script_dir/zb_abc.script {*}$dont_use_args
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
setundef -zero
splitnets -ports
insbuf -buf sg13g2_buf_1 A X
opt_clean -purge
check -assert

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
tee -q -o $out_dir/stat.txt stat -liberty $std_lib
tee -q -o $out_dir/stat.json stat -json -liberty $std_lib
if {$part eq ""} {
  write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
}
