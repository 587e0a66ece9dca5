# gatesyn script: one build of the design for ASAP7 at the slow corner, macros as black boxes
#
# gatesyn tools/synth.tcl TOP LIST SDC OUT_DIR LIB_DIR MACROS DEFINES THREADS [STAGES_DIR]

lassign $argv top list sdc out_dir lib_dir macros defines threads stages_dir

# Standard cells first, since the first library sets the units
set std_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
foreach lib $std_libs {
  read_liberty $lib_dir/$lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Sources from the flat file list
set files {}
set options {}
foreach define $defines {
  lappend options -define $define
}
set handle [open $list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^\+define\+(.+)$} $line -> define]} {
    lappend options -define $define
  } else {
    lappend files $line
  }
}
close $handle
read_rtl -top $top {*}$options $files

# Cells the ASAP7 flow keeps out as well
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads

link_design $top
read_sdc $sdc

# Aim 3% inside the period: area recovery otherwise spends every spare picosecond, and the
# estimate behind the reported slack differs from the optimizer's own by up to about 100 ps
set_layout_estimate -figures {aim 0.97}
# Effort per block from the make include; the allocator's high effort keeps it under its cell
# limit, the receiver stays at the default it was signed off with
set effort medium
if {[info exists ::env(SYNTH_EFFORT)] && $::env(SYNTH_EFFORT) ne ""} {
  set effort $::env(SYNTH_EFFORT)
}
if {$stages_dir eq ""} {
  synthesize -effort $effort
} else {
  # Inner stages guide the equivalence proof and leave the netlist as it is
  synthesize -effort $effort -stages $stages_dir
}

write_netlist $out_dir/$top.v
report_cell_usage

set cells [llength [get_cells *]]
set macro_cells [llength [get_cells -quiet -filter "ref_name =~ fake*" *]]
set slack [worst_slack -max]

set handle [open $out_dir/summary.txt w]
puts $handle "standard cells: [expr {$cells - $macro_cells}] (macros excluded)"
puts $handle "macros: $macro_cells"
if {$slack > 1e29} {
  puts $handle "worst setup slack: none, no timed path"
} else {
  puts $handle [format "worst setup slack: %.1f ps" $slack]
}
close $handle
