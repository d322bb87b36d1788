# =============================================================================
# synth.tcl : synthesis and timing report with gatesyn
# =============================================================================
# Usage: [SYNTH_DEFINES="NAME=VALUE ..."] gatesyn tools/synth.tcl BUILD OUTDIR [TOP]
# Reads rtl/pbr_BUILD.f with the RAM wrapper mapped to register-file macros,
# times it at the slow corner of the PDK and writes the netlist and reports.
# With SYNTH_STAGES set, the inner stages for the equivalence check go to
# OUTDIR/stages. SYNTH_UNITS replaces the list of kept units for layout, and
# SYNTH_BORDERS names the border list whose crossing times are written.

set build    [lindex $argv 0]
set out      [lindex $argv 1]
set top      [expr {[llength $argv] > 2 ? [lindex $argv 2] : "pbr_top"}]
set platform $::env(FLOW_HOME)/platforms/asap7
set libdir   $platform/lib/NLDM

file mkdir $out
set started [clock milliseconds]
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
set_thread_count $threads

# Slow corner cells, macros last
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz]
}
read_liberty $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty $libdir/fakeregfile_64x64.lib
read_liberty $libdir/fakeregfile_128x64.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Sources from the build's file list
set defines {PBR_RAM_MACROS}
set files {}
proc take_list {path} {
  global defines files
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq ""} continue
    if {[string match "+define+*" $line]} {
      lappend defines [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      take_list [string trim [string range $line 3 end]]
    } else {
      lappend files $line
    }
  }
  close $fh
}
take_list rtl/pbr_$build.f

# Options named on the make line replace the build's own values
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach option $::env(SYNTH_DEFINES) {
    set name  [lindex [split $option =] 0]
    set index [lsearch -glob $defines "${name}=*"]
    if {$index < 0} {
      error "option $name is not set by rtl/pbr_$build.f"
    }
    lset defines $index $option
  }
}
set rtl_args {}
foreach define $defines {
  lappend rtl_args -define $define
}
# Units keep their borders, so registers that carry the same op in two units
# are not merged into one net of high fanout. A unit whose feature is left
# out of the build is not kept.
set units {pbr_ingress pbr_report_ingest pbr_sequencer pbr_symbol_resolver \
    pbr_static_check pbr_commit_group pbr_response pbr_audit pbr_egress pbr_control}
set keep_ports {}

# Layout units keep the ports of their text and nothing crosses their
# borders, so a routed unit can be proved against the RTL with the other
# units as black boxes
if {[info exists ::env(SYNTH_UNITS)] && $::env(SYNTH_UNITS) ne ""} {
  set units $::env(SYNTH_UNITS)
  if {![info exists ::env(SYNTH_UNIT_PORTS)] || $::env(SYNTH_UNIT_PORTS) ne "0"} {
    set keep_ports -ports
  }
}
foreach {option unit} {PBR_AUDIT_EN pbr_audit PBR_THROTTLE_EN pbr_throttle \
    PBR_PAIR_LIMIT_EN pbr_pair_table} {
  if {[lsearch -exact $defines $option=0] >= 0} {
    set units [lsearch -all -inline -not -exact $units $unit]
  }
}
set_keep_hierarchy {*}$keep_ports {*}$units
read_rtl -top $top {*}$rtl_args {*}$files
set_design_rules -same_polarity
read_sdc syn/constraints.sdc

# Border list of the layout build, with the unit instances found before the
# kept modules are flattened
set borders {}
if {[info exists ::env(SYNTH_BORDERS)] && $::env(SYNTH_BORDERS) ne ""} {
  source tools/border_times.tcl
  set borders   [border_read $::env(SYNTH_BORDERS)]
  set instances [border_instances $borders]
}

# Nets that reach four or more data pins of registers and macros get their
# buffer trees here rather than in layout. Left to layout, the write data of
# the pair table's register files, driven through the init sweep's gates,
# missed the clock by 395 ps in the layout build before placement.
set_layout_estimate -figures {pin_trees 4}

if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $out/stages
} else {
  synthesize
}

report_worst_slack -max > $out/worst_slack.rpt
report_tns -max >> $out/worst_slack.rpt
report_checks -path_count 20 -format full > $out/paths.rpt
report_checks -path_count 2000 -format end > $out/endpoints.rpt
report_design_area > $out/area.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
write_verilog $out/${top}_$build.v

# Size and slack as one row of the size table
set options [expr {[info exists ::env(SYNTH_DEFINES)] && $::env(SYNTH_DEFINES) ne "" ? \
    $::env(SYNTH_DEFINES) : "-"}]
set macros [dict create]
foreach cell [get_cells -quiet -hierarchical -filter {is_macro == true} *] {
  dict incr macros [get_property $cell ref_name]
}

# The register query also returns the macros
set registers 0
foreach cell [all_registers -cells] {
  if {![string is true -strict [get_property $cell is_macro]]} {
    incr registers
  }
}
set macro_count 0
set macro_kinds {}
dict for {kind count} $macros {
  incr macro_count $count
  lappend macro_kinds "$kind $count"
}
set size [open $out/size.rpt w]
puts $size [format "%-10s %-28s %9s %10s %7s %12s %9s  %s" Build Options Cells Registers Macros \
    "Slack (ps)" "TNS (ps)" "Macro kinds"]
puts $size [format "%-10s %-28s %9d %10d %7d %+12.1f %9.1f  %s" $build $options \
    [llength [get_cells -hierarchical *]] $registers $macro_count \
    [worst_slack -max] [total_negative_slack -max] \
    [expr {[llength $macro_kinds] > 0 ? [join $macro_kinds ", "] : "-"}]]
close $size

if {[llength $borders] > 0} {
  border_times $borders $instances $out
}

# Run time and peak memory, from the kernel's high-water mark
set peak_kb 0
set status [open /proc/self/status]
foreach line [split [read $status] "\n"] {
  if {[string match "VmHWM:*" $line]} {
    set peak_kb [lindex $line 1]
  }
}
close $status
set seconds [expr {([clock milliseconds] - $started) / 1000}]
set run [open $out/run.rpt w]
puts $run [format "%-10s %-28s %7s %12s %18s" Build Options Threads "Wall time" "Peak memory (GiB)"]
puts $run [format "%-10s %-28s %7d %12s %18.1f" $build $options $threads \
    [format "%d:%02d" [expr {$seconds / 60}] [expr {$seconds % 60}]] [expr {$peak_kb / 1048576.0}]]
close $run
