# =============================================================================
# layout.sdc : clock and port timing of one layout unit
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set clk_period    2777
set clk_insertion 350
set fast_ratio    0.5

create_clock -name clk -period $clk_period [get_ports clk]

# Ports are timed against a virtual clock that arrives as late as the real one
# does through the tree, because every neighbour of a unit is a register on
# the same tree. An ideal port clock made hold repair buffer every port path
# by the insertion delay. The virtual latency is source latency, since
# network latency on a virtual clock is dropped once the tree is built, and
# clk carries the same value as ideal latency before the tree. The value is
# the largest insertion at WC that an ideal port clock gave, 345 ps on
# pbr_static_check. Smaller trees are padded up to it.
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
# more than one period. Each port on these paths is given instead the time at
# which the path crosses it, taken as the same share of the period as on the
# worst path through that port in the synthesis of the whole layout build
# before placement (make pnr-synth). The driving unit gets that time and the
# reading unit the rest of the period, so the units on a path add up to
# exactly one period. Values are in ps at the slow corner.
#
# The key feeds the lookup ports and the throttles, and its bits cross at
# different times. It takes the share of its path through pair.lookup, which
# leaves the book the least time. A share from its longest path (1708.1 of
# 2425.1 ps, into the throttles) would fall after the time at which the
# exposure engine must drive its lookup ports.
#
# The share before placement leaves out the wire of the large units, so the
# order book and pair table ran several hundred ps late after route while
# their neighbours had time to spare. Each arrival is therefore moved by a
# routed correction, half the difference between the reader's and the
# driver's routed slack at the worst port of the border, so the routed slack
# is shared equally across it.
#
# border            crossing    path  routed
set border_timing {
  book_fail            348.9  1552.3     361
  credit_fail          784.4  1947.7     -48
  long_fail            615.3  1786.1     376
  short_fail           590.2  1761.7     399
  pair_full            810.9  1949.2     345
  pair_found           518.8  1763.3    1098
  message_fail         835.8  1893.6    -146
  notional_fail        939.9  1977.4    -181
  commit              1057.0  1977.4     217
  pair_commit         1103.4  1668.7      13
  key                  804.9  1532.8    -343
  lookup               971.1  1532.8    -405
  lookup_bucket       1150.5  1717.9    -606
  lookup_account      1284.5  1500.0    -699
  lookup_sym_key      1140.5  1495.1    -623
  same_pair             92.6  1619.6      46
  same_bucket           92.9  1571.3     246
  need_pair             94.6  1267.5     538
  quantity_any          94.8  1358.9     473
  check                100.6  1366.3     462
  op_buy                98.3  1379.2     460
  op_active            183.8  1372.2     413
  short_bound          108.7  1761.7     164
  long_bound           113.1  1786.1      53
  tag_account          139.5  1510.1       6
  tag_sym_key          146.5  1625.5      19
}

# Ports of each unit on those borders. The registered exposure outputs in
# pair_chain reach the pair table results or its bucket view in the same
# cycle, and a quarter period at those pair table inputs would leave too
# little for the logic behind them.
set pair_chain {same_pair same_bucket need_pair quantity_any check op_buy op_active \
    short_bound long_bound tag_account tag_sym_key}
set border_ports [dict create]
dict set border_ports pbr_order_book {
  book_fail book_fail
  key       key
  commit    commit
}
dict set border_ports pbr_verdict {
  book_fail     book_fail
  credit_fail   credit_fail
  long_fail     long_fail
  short_fail    short_fail
  pair_full     pair_full
  pair_found    pair_found
  message_fail  message_fail
  notional_fail notional_fail
  commit        commit
}
dict set border_ports pbr_throttle {
  message_fail  message_fail
  notional_fail notional_fail
  commit        commit
  key           key
}
set exposure_ports {
  credit_fail          credit_fail
  commit               commit
  key                  key
  pair.commit          pair_commit
  pair.lookup          lookup
  pair.lookup_bucket0  lookup_bucket
  pair.lookup_bucket1  lookup_bucket
  pair.lookup_account  lookup_account
  pair.lookup_sym_key  lookup_sym_key
}
set pair_ports {
  bus.long_fail        long_fail
  bus.short_fail       short_fail
  bus.full             pair_full
  bus.found            pair_found
  bus.commit           pair_commit
  bus.lookup           lookup
  bus.lookup_bucket0   lookup_bucket
  bus.lookup_bucket1   lookup_bucket
  bus.lookup_account   lookup_account
  bus.lookup_sym_key   lookup_sym_key
}
foreach border $pair_chain {
  lappend exposure_ports pair.$border $border
  lappend pair_ports     bus.$border  $border
}
dict set border_ports pbr_exposure   $exposure_ports
dict set border_ports pbr_pair_table $pair_ports

# A port that is not found stops the run, because a budget that binds
# nothing would leave its path timed by the quarter period again
set unit [current_design]
if {[dict exists $border_ports $unit]} {
  dict for {name border} [dict get $border_ports $unit] {
    set index [lsearch -exact $border_timing $border]
    if {$index < 0 || $index % 4 != 0} {
      error "layout.sdc: border $border has no timing"
    }
    lassign [lrange $border_timing $index+1 $index+3] crossing path routed
    set arrival [expr {$clk_period * $crossing / $path + $routed}]
    set ports   [get_ports -quiet $name]
    if {[llength $ports] == 0} {
      error "layout.sdc: $unit has no port $name for border $border"
    }
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
        set_input_delay -max $arrival -clock clk_port $port
      } else {
        set_output_delay -max [expr {$clk_period - $arrival}] -clock clk_port $port
      }
    }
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
