# =============================================================================
# clock_insertion.tcl : register clock insertion after the tree
# =============================================================================

# The late arrival over both corners is the one at WC. Macro clock pins are
# left out, because their trees are inside the macro model.
set registers 0
set unclocked 0
set total     0.0
set minimum   {}
set maximum   {}
foreach pin [all_registers -clock_pins -edge_triggered] {
  if {[get_property [get_cells -of_objects $pin] is_macro]} {
    continue
  }
  set arrival [get_property $pin arrival_max_rise]
  if {![string is double -strict $arrival] || abs($arrival) > 1e6} {
    incr unclocked
    continue
  }
  incr registers
  set total [expr {$total + $arrival}]
  if {$minimum eq "" || $arrival < $minimum} {
    set minimum $arrival
  }
  if {$maximum eq "" || $arrival > $maximum} {
    set maximum $arrival
  }
}

# Port latency that the tree was built against, from the constraints that
# this step loaded, because the tree leans towards the port clock
set timed {}
set fh [open $::env(RESULTS_DIR)/3_place.sdc]
foreach line [split [read $fh] "\n"] {
  if {[regexp {^set_clock_latency -source ([-0-9.]+) \[get_clocks \{?clk_port\}?\]} $line -> value]} {
    set timed $value
  }
}
close $fh
if {$timed eq ""} {
  error "clock_insertion.tcl: no source latency of clk_port in 3_place.sdc"
}

set report [open $::env(REPORTS_DIR)/4_cts_insertion.rpt w]
puts $report [format "timed_ps   %.1f" $timed]
puts $report [format "registers  %d" $registers]
puts $report [format "unclocked  %d" $unclocked]
if {$registers > 0} {
  puts $report [format "minimum_ps %.1f" $minimum]
  puts $report [format "mean_ps    %.1f" [expr {$total / $registers}]]
  puts $report [format "maximum_ps %.1f" $maximum]
}
close $report
report_clock_latency -corner WC
