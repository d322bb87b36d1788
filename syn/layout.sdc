# =============================================================================
# layout.sdc : clock and port timing of one layout unit
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set clk_period 2777
set fast_ratio 0.5

create_clock -name clk -period $clk_period [get_ports clk]

# Rows of a generated or hand-kept table
proc table_rows {path width} {
  set rows {}
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    if {[llength $line] != $width} {
      error "layout.sdc: $path: unparsed line: $line"
    }
    lappend rows $line
  }
  close $fh
  return $rows
}

# The chip's clock tree balances the registers of every unit to one latency,
# so the registers that face a unit's ports are clocked when the unit's own
# registers are. Ports are therefore timed against a virtual clock whose
# source latency is the unit's own insertion, the mean over its registers at
# WC after clock tree synthesis, from the latency table. One figure for every
# unit (350 ps) left the pair table, whose tree inserts about 1,100 ps, with
# hold buffers on its input paths and its outputs starting about 770 ps late.
# The latency is source latency, since network latency on a virtual clock is
# dropped once the tree is built, and clk carries the same value as ideal
# latency before the tree.
set unit [current_design]
set latencies [dict create]
if {[file exists $::env(PORT_LATENCY)]} {
  foreach row [table_rows $::env(PORT_LATENCY) 6] {
    dict set latencies [lindex $row 0] [lindex $row 3]
  }
}

# Clock tree synthesis leans the tree towards the port clock, so make
# pnr-cts builds it with no port latency to measure the unit's own tree. A
# unit that the table lacks stops any other run.
if {[info exists ::env(PORT_LATENCY_MEASURE)]} {
  set clk_insertion 0
  puts "layout.sdc: $unit is measured with no port latency"
} elseif {[dict exists $latencies $unit]} {
  set clk_insertion [dict get $latencies $unit]
} else {
  error "layout.sdc: $unit has no port latency in $::env(PORT_LATENCY)"
}

create_clock -name clk_port -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks clk_port]
set_clock_latency         $clk_insertion [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
set timed_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk kill_in}} {
    lappend timed_inputs $port
  }
}
set timed_outputs [all_outputs]

# A quarter period either side for the neighbour's logic and wire. The
# minimum input delay is the clock-to-output time of a flop at BC.
set port_budget     [expr {0.25 * $clk_period}]
set input_delay_min 20

# The virtual latency is the same at both corners, but the tree at BC takes
# half its WC insertion (171 ps against 347 ps on pbr_ingress). The minimum
# output delay takes that difference off the hold requirement, so an output
# must hold for the neighbour's minimum input delay past the real edge at BC.
# At WC the check is looser, which BC covers because every path is slower at
# WC. Inputs are held in full at WC, where the tree meets the virtual clock.
set output_delay_min [expr {(1.0 - $fast_ratio) * $clk_insertion - $input_delay_min}]

set_input_delay  -max $port_budget      -clock clk_port $timed_inputs
set_input_delay  -min $input_delay_min  -clock clk_port $timed_inputs
set_output_delay -max $port_budget      -clock clk_port $timed_outputs
set_output_delay -min $output_delay_min -clock clk_port $timed_outputs

# -----------------------------------------------------------------------------
# Commit group borders
# -----------------------------------------------------------------------------
# The commit and the c4 key pass from unit to unit in the commit group with
# no register between them, so a quarter period on each side could add up to
# more than one period. Each port on these paths takes instead the arrival of
# its border, which the reading unit gets as its input delay and the driving
# unit as the rest of the period, so the units on a path add up to exactly
# one period. The border list is kept by hand and the arrivals are generated
# from synthesis and the routed units. Values are in ps at the slow corner.
set arrivals [dict create]
foreach row [table_rows $::env(PORT_BUDGETS) 5] {
  dict set arrivals [lindex $row 0] [lindex $row 4]
}

# A port that is not found stops the run, because a budget that binds
# nothing would leave its path timed by the quarter period again
foreach row [table_rows $::env(PORT_BORDERS) 4] {
  lassign $row border role owner name
  if {$owner ne $unit || $role eq "via"} {
    continue
  }
  if {![dict exists $arrivals $border]} {
    error "layout.sdc: border $border has no arrival"
  }
  set arrival [dict get $arrivals $border]
  set ports   [get_ports -quiet $name]
  if {[llength $ports] == 0} {
    error "layout.sdc: $unit has no port $name for border $border"
  }
  if {$role eq "reads"} {
    set_input_delay -max $arrival -clock clk_port $ports
  } else {
    set_output_delay -max [expr {$clk_period - $arrival}] -clock clk_port $ports
  }
}

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The kill pin is asynchronous and is sampled by the synchronizer wrapper, so
# no path from it is timed.
set kill_port [get_ports -quiet kill_in]
if {[llength $kill_port] > 0} {
  set_false_path -from $kill_port
}
