# =============================================================================
# signoff_report.tcl : routed figures per corner for the report reader
# =============================================================================

set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Cell and macro counts
set cells       0
set macros      0
set placed_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {$type eq "BLOCK"} {
    incr macros
    set placed_area [expr {$placed_area + $area}]
  } elseif {$type in {CORE CORE_TIEHIGH CORE_TIELOW}} {
    incr cells
    set placed_area [expr {$placed_area + $area}]
  }
}

# Core area and utilization
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

puts $report [format "cells           %d" $cells]
puts $report [format "macros          %d" $macros]
puts $report [format "core_area_um2   %.1f" $core_area]
puts $report [format "utilization_pct %.1f" [expr {100.0 * $placed_area / $core_area}]]

# Slack per corner, from the extracted parasitics
foreach corner $::env(CORNERS) {
  puts $report [format "setup_ws_%s     %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "setup_tns_%s    %.1f" $corner [total_negative_slack -max -corner $corner]]
  puts $report [format "hold_ws_%s      %.1f" $corner [worst_slack -min -corner $corner]]
  puts $report [format "hold_tns_%s     %.1f" $corner [total_negative_slack -min -corner $corner]]
}

# Reset, which is timed like any other input from placement on
set reset_path [lindex [find_timing_paths -from [get_ports rst_n] -path_delay max -sort_by_slack] 0]
if {$reset_path ne ""} {
  puts $report [format "reset_setup_ws  %.1f" [get_property $reset_path slack]]
}

puts $report [format "routed          %d" [design_is_routed]]
close $report

# Clock insertion and worst hold path at the fast corner, for reading only
set detail $::env(REPORTS_DIR)/6_signoff_clock.rpt
close [open $detail w]
foreach corner $::env(CORNERS) {
  if {[catch {report_clock_latency -corner $corner >> $detail} message]} {
    puts "clock latency at $corner not reported: $message"
  }
}
report_checks -path_delay min -corner BC -format full_clock_expanded >> $detail

# Worst setup slack at WC through each port, one line per bus, for reading
# the port budgets against the routed unit
set ports_report [open $::env(REPORTS_DIR)/6_signoff_ports.rpt w]
set buses [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $port
}
dict for {bus ports} $buses {
  set path [lindex [find_timing_paths -through $ports -path_delay max -corner WC -sort_by_slack] 0]
  if {$path eq ""} {
    puts $ports_report [format "%-40s %4d unconstrained" $bus [llength $ports]]
    continue
  }
  puts $ports_report [format "%-40s %4d %9.1f %s -> %s" $bus [llength $ports] \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
close $ports_report
