source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

proc value_or_zero {table args} {
  if {[dict exists $table {*}$args]} {
    return [dict get $table {*}$args]
  }
  return 0
}

set block [ord::get_db_block]
set units_per_micron [$block getDefUnits]

# area per top-level instance
set area [dict create]
set macros [dict create]
foreach inst [$block getInsts] {
  set path [split [string map {\\ ""} [$inst getName]] /.]
  set unit [expr {[llength $path] > 1 ? [lindex $path 0] : "(top level)"}]
  set master [$inst getMaster]
  set cell_area [expr {double([$master getWidth]) * [$master getHeight] / $units_per_micron / $units_per_micron}]
  set kind [expr {[$master isBlock] ? "macro" : "cell"}]
  dict set area $unit $kind [expr {[value_or_zero $area $unit $kind] + $cell_area}]
  if {$kind == "macro"} {
    dict incr macros $unit
  }
}

set report [open $::env(REPORTS_DIR)/synth_unit_area.txt w]
set line [format "%-32s %16s %16s %8s" instance "cell area (um2)" "macro area (um2)" macros]
puts $line
puts $report $line
set total_cells 0.0
set total_macros 0.0
foreach unit [lsort [dict keys $area]] {
  set cells [value_or_zero $area $unit cell]
  set macro_area [value_or_zero $area $unit macro]
  set line [format "%-32s %16.1f %16.1f %8d" $unit $cells $macro_area [value_or_zero $macros $unit]]
  puts $line
  puts $report $line
  set total_cells [expr {$total_cells + $cells}]
  set total_macros [expr {$total_macros + $macro_area}]
}
set line [format "%-32s %16.1f %16.1f" total $total_cells $total_macros]
puts $line
puts $report $line
close $report

# Synthesis leaves high-fanout nets unbuffered, so buffers are inserted
# before timing. The reset net is still one net with the fanout of every
# control flop until placement, so paths from rst_n are left out.
repair_design
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
set setup_report $::env(REPORTS_DIR)/synth_setup_wc.txt
report_checks -corner WC -path_delay max -group_path_count 10 -format end
report_checks -corner WC -path_delay max -group_path_count 10 -format end > $setup_report
report_checks -corner WC -path_delay max -group_path_count 3 -fields {fanout cap slew} >> $setup_report
report_worst_slack -max
report_tns
puts "unit area: $::env(REPORTS_DIR)/synth_unit_area.txt"
puts "setup paths at the slow corner: $setup_report"
