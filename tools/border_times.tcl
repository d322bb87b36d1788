# =============================================================================
# border_times.tcl : path crossing times at layout unit borders
# =============================================================================

# -----------------------------------------------------------------------------
# Border list
# -----------------------------------------------------------------------------
proc border_read {path} {
  set rows {}
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    if {[llength $line] != 4 || [lindex $line 1] ni {drives reads via}} {
      error "$path: unparsed line: $line"
    }
    lappend rows $line
  }
  close $fh
  if {[llength $rows] == 0} {
    error "$path: no borders"
  }
  return $rows
}

# Kept modules are gone from the queries after synthesis, so each unit's
# instance is looked up before it
proc border_instances {rows} {
  set instances [dict create]
  foreach row $rows {
    set unit [lindex $row 2]
    if {[dict exists $instances $unit]} {
      continue
    }
    set cells [get_cells -quiet -hierarchical -filter "ref_name == $unit"]
    if {[llength $cells] != 1} {
      error "border unit $unit has [llength $cells] instances, not one"
    }
    dict set instances $unit [get_full_name [lindex $cells 0]]
  }
  return $instances
}

proc border_nets {instance port} {
  set nets {}
  foreach net [get_nets -quiet "$instance/$port*"] {
    set name [string range [get_full_name $net] [string length "$instance/$port"] end]
    if {$name eq "" || [regexp {^\[[0-9]+\]$} $name]} {
      lappend nets $net
    }
  }
  if {[llength $nets] == 0} {
    error "no net at port $port of $instance"
  }
  return $nets
}

proc border_owner {pin instances} {
  foreach instance $instances {
    if {[string first "$instance/" $pin] == 0} {
      return $instance
    }
  }
  return ""
}

# -----------------------------------------------------------------------------
# Worst path through each border
# -----------------------------------------------------------------------------
# The crossing is the time at the last cell of the driving unit before the
# path first enters a reading unit. Times count from the launching edge.
proc border_times {rows instances out} {
  set borders {}
  foreach row $rows {
    if {[lindex $row 0] ni $borders} {
      lappend borders [lindex $row 0]
    }
  }
  set table [open $out/border_times.txt w]
  puts $table [format "# %-16s %9s %9s %9s  %s" border crossing path slack "startpoint -> endpoint"]
  set detail $out/border_paths.rpt
  close [open $detail w]
  set scratch $out/border_path.tmp

  foreach border $borders {
    set driver   ""
    set readers  {}
    set through  {}
    set via      {}
    foreach row $rows {
      lassign $row name role unit port
      if {$name ne $border} {
        continue
      }
      set instance [dict get $instances $unit]
      switch $role {
        drives {
          if {$driver ne "" && $driver ne $instance} {
            error "border $border has two driving units"
          }
          set driver $instance
          lappend through {*}[border_nets $instance $port]
        }
        reads {
          lappend readers $instance
        }
        via {
          lappend via {*}[border_nets $instance $port]
        }
      }
    }
    if {$driver eq "" || [llength $readers] == 0} {
      error "border $border needs a driving and a reading unit"
    }

    if {[llength $via] > 0} {
      report_checks -through $through -through $via -format full > $scratch
    } else {
      report_checks -through $through -format full > $scratch
    }
    set fh [open $scratch]
    set text [read $fh]
    close $fh
    file delete $scratch
    set fh [open $detail a]
    puts $fh "Border $border\n$text"
    close $fh

    # Path lines: delay time edge fanout load slew pin -> pin (cell) net
    set crossing   ""
    set arrival    ""
    set slack      ""
    set startpoint ""
    set endpoint   ""
    set last_unit  ""
    set last_time  ""
    foreach line [split $text "\n"] {
      if {[regexp {^Startpoint ([^,\s]+)} $line -> name]} {
        set startpoint $name
      } elseif {[regexp {^Endpoint (\S+),} $line -> name]} {
        set endpoint $name
      } elseif {[regexp {^\s*(-?[0-9.]+)\s+arrival at } $line -> value]} {
        set arrival $value
      } elseif {[regexp {^\s*(-?[0-9.]+)\s+slack } $line -> value]} {
        set slack $value
      } elseif {[regexp {^\s*-?[0-9.]+\s+(-?[0-9.]+)\s+[v^]\s+\d+\s+\S+\s+\S+\s+(\S+) -> } $line -> time pin]} {
        set unit [border_owner $pin [dict values $instances]]
        if {$unit eq ""} {
          continue
        }
        if {$crossing eq "" && $last_unit eq $driver && $unit in $readers} {
          set crossing $last_time
        }
        set last_unit $unit
        set last_time $time
      }
    }
    if {$arrival eq "" || $slack eq ""} {
      error "border $border: no timed path through [lindex $through 0]"
    }
    if {$crossing eq ""} {
      error "border $border: the worst path does not pass from $driver into a reading unit"
    }
    puts $table [format "%-18s %9.1f %9.1f %9.1f  %s -> %s" $border $crossing $arrival $slack \
      $startpoint $endpoint]
  }
  close $table
}
