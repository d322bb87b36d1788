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

# Pins of the given units on the port nets
proc border_loads {nets readers} {
  set loads {}
  foreach net $nets {
    foreach pin [get_pins -quiet -of_objects $net] {
      if {[border_owner [get_full_name $pin] $readers] ne ""} {
        lappend loads $pin
      }
    }
  }
  return $loads
}

proc border_owner {pin instances} {
  foreach instance $instances {
    if {[string first "$instance/" $pin] == 0} {
      return $instance
    }
  }
  return ""
}

# Paths read per border before one that crosses it must be found
set border_paths 200

# Crossing of one path in full format, or nothing when it does not pass from
# the driving unit into a load pin of the border. Path lines: delay time edge
# fanout load slew pin -> pin.
proc border_crossing {block driver loads instances} {
  set crossing   ""
  set arrival    ""
  set slack      ""
  set startpoint ""
  set endpoint   ""
  set last_unit  ""
  set last_time  ""
  foreach line [split $block "\n"] {
    if {[regexp {^Startpoint ([^,\s]+)} $line -> name]} {
      set startpoint $name
    } elseif {[regexp {^Endpoint ([^,\s]+)} $line -> name]} {
      set endpoint $name
    } elseif {[regexp {^\s*(-?[0-9.]+)\s+arrival at } $line -> value]} {
      set arrival $value
    } elseif {[regexp {^\s*(-?[0-9.]+)\s+slack } $line -> value]} {
      set slack $value
    } elseif {[regexp {^\s*-?[0-9.]+\s+(-?[0-9.]+)\s+[v^]\s+\d+\s+\S+\s+\S+\s+(\S+) -> } $line -> time pin]} {
      set unit [border_owner $pin $instances]
      if {$unit eq ""} {
        continue
      }
      if {$crossing eq "" && $last_unit eq $driver && [dict exists $loads $pin]} {
        set crossing $last_time
      }
      set last_unit $unit
      set last_time $time
    }
  }
  if {$arrival eq "" || $slack eq ""} {
    error "unparsed path through a border: [string range $block 0 200]"
  }
  if {$crossing eq ""} {
    return {}
  }
  return [list $crossing $arrival $slack $startpoint $endpoint]
}

# -----------------------------------------------------------------------------
# Worst path through each border
# -----------------------------------------------------------------------------
# The crossing is the time at the last cell of the driving unit before the
# path enters a reading unit by the border. Times count from the launching
# edge.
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
          set via_unit $instance
        }
      }
    }
    if {$driver eq "" || [llength $readers] == 0} {
      error "border $border needs a driving and a reading unit"
    }

    # Paths are taken through the reading units' pins on the port nets,
    # because the nets also feed the driving unit and other units
    set loads [border_loads $through $readers]
    if {[llength $loads] == 0} {
      error "border $border: no reading unit pin on the nets of [lindex $through 0]"
    }
    if {[llength $via] > 0} {
      set others [lsearch -all -inline -not -exact [dict values $instances] $via_unit]
      set via_loads [border_loads $via $others]
      if {[llength $via_loads] == 0} {
        error "border $border: no pin of another unit on the nets of [lindex $via 0]"
      }
      report_checks -through $loads -through $via_loads -path_count $::border_paths -format full \
        > $scratch
    } else {
      report_checks -through $loads -path_count $::border_paths -format full > $scratch
    }
    set fh [open $scratch]
    set text [read $fh]
    close $fh
    file delete $scratch

    set blocks {}
    foreach line [split $text "\n"] {
      if {[string match "Endpoint *" $line]} {
        lappend blocks $line
      } elseif {[llength $blocks] > 0} {
        lset blocks end "[lindex $blocks end]\n$line"
      }
    }
    set load_names [dict create]
    foreach pin $loads {
      dict set load_names [get_full_name $pin] 1
    }
    set found 0
    set paths 0
    foreach block $blocks {
      incr paths
      set result [border_crossing $block $driver $load_names [dict values $instances]]
      if {[llength $result] > 0} {
        set found 1
        break
      }
    }
    if {$paths == 0} {
      error "border $border: no timed path through [lindex $through 0]"
    }
    if {!$found} {
      error "border $border: none of the $paths worst paths passes from $driver into a reading unit"
    }
    lassign $result crossing arrival slack startpoint endpoint
    set fh [open $detail a]
    puts $fh "Border $border, path $paths of those through its driving ports\n$block"
    close $fh
    puts $table [format "%-18s %9.1f %9.1f %9.1f  %s -> %s" $border $crossing $arrival $slack \
      $startpoint $endpoint]
  }
  close $table
}
