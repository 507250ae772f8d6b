source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

proc value_or_zero {table args} {
  if {[dict exists $table {*}$args]} {
    return [dict get $table {*}$args]
  }
  return 0
}

proc pin_name {pin} {
  return [string map {\\ ""} [get_full_name $pin]]
}

set block [ord::get_db_block]
set units_per_micron [$block getDefUnits]
set flop_masters [dict create]
foreach register [all_registers -cells -edge_triggered] {
  dict set flop_masters [get_property $register ref_name] 1
}

# area, cells, flip-flops and macros per child instance
set children [dict create]
set totals [dict create]
foreach inst [$block getInsts] {
  set name [string map {\\ ""} [$inst getName]]
  set path [split $name /]
  set child [expr {[llength $path] > 1 ? [lindex $path 0] : "(own logic)"}]
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units_per_micron / $units_per_micron}]
  if {[$master isBlock]} {
    # macro names give words x bits
    if {![regexp {^fake(?:ram|regfile)7?_([0-9]+)x([0-9]+)$} [$master getName] -> words width]} {
      error "report: macro [$master getName] has no size in its name"
    }
    set counts [list macros 1 macro_area $area macro_bits [expr {$words * $width}]]
  } else {
    set flop [expr {[dict exists $flop_masters [$master getName]] ? 1 : 0}]
    set counts [list cells 1 cell_area $area flops $flop]
  }
  foreach {key amount} $counts {
    dict set children $child $key [expr {[value_or_zero $children $child $key] + $amount}]
    dict set totals $key [expr {[value_or_zero $totals $key] + $amount}]
  }
}

set area_report $::env(REPORTS_DIR)/synth_unit_area.txt
set report [open $area_report w]
puts $report [format "%-40s %14s %9s %8s %7s %10s" instance "cell area um2" cells flops macros "macro bits"]
foreach child [lsort [dict keys $children]] {
  puts $report [format "%-40s %14.1f %9d %8d %7d %10d" $child \
    [value_or_zero $children $child cell_area] [value_or_zero $children $child cells] \
    [value_or_zero $children $child flops] [value_or_zero $children $child macros] \
    [value_or_zero $children $child macro_bits]]
}
close $report

# untimed endpoints, loops or unclocked flip-flops would hide paths
with_output_to_variable setup_issues {
  check_setup -verbose -unconstrained_endpoints -no_clock -loops -multiple_clock
}
if {[string trim $setup_issues] != ""} {
  puts $setup_issues
  error "report: the timing setup is incomplete"
}

# Synthesis leaves overloaded nets, reset among them, so their drivers are
# sized up first. Without placement no buffer is inserted, so a high-fanout
# net stays slower here than it will be after layout.
repair_design
set setup_report $::env(REPORTS_DIR)/synth_setup_wc.txt
report_checks -corner WC -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end > $setup_report
report_checks -corner WC -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} >> $setup_report

# worst path and its logic levels
set worst [find_timing_paths -corner WC -path_delay max -group_path_count 1 -sort_by_slack]
if {[llength $worst] != 1} {
  error "report: no constrained setup path"
}
set worst [lindex $worst 0]
set start [get_property $worst startpoint]
set levels [expr {[get_property $start is_port] ? 0 : -1}]
foreach point [get_property $worst points] {
  set pin [get_property $point pin]
  if {![get_property $pin is_port] && [get_property $pin direction] == "output"} {
    incr levels
  }
}

# mapping script as the synthesis log names it
set log [open $::env(LOG_DIR)/1_2_yosys.log]
if {![regexp {Using ABC (area|speed) script} [read $log] -> abc_script]} {
  error "report: the synthesis log names no ABC script"
}
close $log

set summary [open $::env(REPORTS_DIR)/synth_unit.txt w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "abc_script $abc_script"
foreach key {cell_area cells flops macros macro_bits} {
  puts $summary "$key [value_or_zero $totals $key]"
}
puts $summary "setup_slack_wc [format %.1f [get_property $worst slack]]"
puts $summary "worst_start [pin_name $start]"
puts $summary "worst_end [pin_name [get_property $worst endpoint]]"
puts $summary "worst_levels $levels"
puts $summary "setup_tns_wc [format %.1f [sta::total_negative_slack_cmd max]]"
close $summary

report_worst_slack -max
puts "area per instance: $area_report"
puts "setup paths at the slow corner: $setup_report"
