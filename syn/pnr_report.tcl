source $::env(SCRIPTS_DIR)/load.tcl

# the last stage whose result exists, with the constraints it was run with
set stages {
  6_final 6_final finish
  5_route 5_route route
  5_1_grt 5_1_grt grt
  4_cts 4_cts cts
  3_place 3_place place
  3_4_place_resized 2_floorplan resize
  3_3_place_gp 2_floorplan gpl
  2_floorplan 2_floorplan floorplan
  2_3_floorplan_tapcell 2_1_floorplan tapcell
  2_2_floorplan_macro 2_1_floorplan macro
  2_1_floorplan 2_1_floorplan init
}
set stage ""
foreach {result constraints name} $stages {
  if {[file exists $::env(RESULTS_DIR)/$result.odb] && [file exists $::env(RESULTS_DIR)/$constraints.sdc]} {
    set stage $name
    break
  }
}
if {$stage == ""} {
  error "pnr report: no stage result in $::env(RESULTS_DIR)"
}
load_design $result.odb $constraints.sdc
if {[lsearch {finish route grt cts} $stage] >= 0} {
  set_propagated_clock [all_clocks]
}

# Standard cells have no location before global placement, so the floorplan
# is timed without wires and with the drivers of overloaded nets sized up for
# this report only, as in the synthesis report.
if {[lsearch {floorplan tapcell macro init} $stage] >= 0} {
  repair_design
} else {
  estimate_parasitics [expr {[lsearch {finish route grt} $stage] >= 0 ? "-global_routing" : "-placement"}]
}

proc corner_slack {corner delay} {
  set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 -sort_by_slack]
  if {[llength $paths] != 1} {
    error "pnr report: no constrained $delay path at $corner"
  }
  return [get_property [lindex $paths 0] slack]
}

proc corner_tns {corner delay} {
  set total 0.0
  foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 100000 \
      -endpoint_path_count 1 -slack_max 0] {
    set total [expr {$total + [get_property $path slack]}]
  }
  return $total
}

set block [ord::get_db_block]
set units [$block getDefUnits]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $units / $units}]
set cell_area 0.0
set standard_cells 0
set standard_area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units / $units}]
  if {[$master isFiller]} {
    continue
  }
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] != "CORE_WELLTAP"} {
    incr standard_cells
    set standard_area [expr {$standard_area + $area}]
  }
}

# router violations exist only once detailed routing has run
set drc -1
if {[lsearch {finish route} $stage] >= 0} {
  set report $::env(REPORTS_DIR)/5_route_drc.rpt
  set drc 0
  if {[file exists $report]} {
    set handle [open $report]
    set drc [regexp -all -line {^\s*violation type:} [read $handle]]
    close $handle
  }
}

set summary [open $::env(REPORTS_DIR)/pnr_unit.txt w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "stage $stage"
foreach corner {WC BC} {
  set lower [string tolower $corner]
  puts $summary "setup_wns_$lower [format %.1f [corner_slack $corner max]]"
  puts $summary "setup_tns_$lower [format %.1f [corner_tns $corner max]]"
  puts $summary "hold_wns_$lower [format %.1f [corner_slack $corner min]]"
  puts $summary "hold_tns_$lower [format %.1f [corner_tns $corner min]]"
}
puts $summary "core_area [format %.1f $core_area]"
puts $summary "utilization [format %.3f [expr {$cell_area / $core_area}]]"
puts $summary "cells $standard_cells"
puts $summary "cell_area [format %.1f $standard_area]"
puts $summary "macros $macros"
puts $summary "drc $drc"
close $summary
puts "pnr report: $::env(REPORTS_DIR)/pnr_unit.txt"
