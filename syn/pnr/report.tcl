# Routed netlist, wiring and timing at both corners of the routed layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

set design $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set summary [open $reports/pnr_summary.txt w]

# Netlist without taps, fillers and decaps
write_verilog -remove_cells [find_physical_only_masters] $results/${design}_routed.v
puts $summary "netlist $results/${design}_routed.v"

# Wiring
#
# Power nets and nets with fewer than two pins have nothing to route, so they are not counted.
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } else {
    lappend unrouted [$net getName]
  }
}
puts $summary "nets $signal_nets routed $routed_nets"
foreach name [lrange $unrouted 0 19] {
  puts $summary "unrouted $name"
}

# Supply nets joined from every shape to the pins
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net -error_file $reports/pnr_grid_$net.rpt} connected]} {
    set connected 0
  }
  puts $summary "grid $net connected $connected"
}

# Area
set core [$block getCoreArea]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set std_area 0.0
set macro_cells 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_cells
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr std_cells
    set std_area [expr {$std_area + $area}]
  }
}
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary [format "die %.2f %.2f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $summary [format "cells %d macros %d" $std_cells $macro_cells]
puts $summary [format "utilization %.1f" [expr {100.0 * ($std_area + $macro_area) / $core_area}]]

# Parasitics from the routed wires
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $results/${design}_routed.spef
read_spef $results/${design}_routed.spef

# Slack at each corner, in picoseconds
foreach corner $::env(CORNERS) {
  foreach {check limit} {setup max hold min} {
    set worst [worst_slack -$limit -corner $corner]
    set total [total_negative_slack -$limit -corner $corner]
    puts $summary [format "timing %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
  report_checks -corner $corner -path_delay max -group_path_count 5 -fields {fanout cap slew} \
    > $reports/pnr_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 -fields {fanout cap slew} \
    > $reports/pnr_hold_$corner.rpt
}

# Constraints
#
# check_setup writes nothing when every port has its minimum and maximum delay and every
# endpoint is timed, so an empty file is the clean result. It runs after the slacks so that the
# library notes of the first timing update stay out of the file.
check_setup -verbose > $reports/pnr_check_setup.rpt
puts $summary [format "period %.1f" [get_property [get_clocks clk] period]]
report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/pnr_limits.rpt

close $summary
