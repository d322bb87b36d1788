# =============================================================================
# macro_columns.tcl : register-file macros in columns facing the cells
# =============================================================================

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Macro origins sit 0.012 um right of the 0.048 um M5 grid, so an M5 track runs
# down the left edge of every pin. A via there keeps the 0.072 um that the wide
# M4 blockage of the macro needs, where one on the pin centre does not. Rows
# are 0.27 um, so y steps by 2.16 um to keep the pins on M4 tracks as well.
set grid_x   [expr {round(0.048 * $dbu)}]
set offset_x [expr {round(0.012 * $dbu)}]
set grid_y   [expr {round(2.160 * $dbu)}]

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
set by_name {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && ![$inst isFixed]} {
    dict set by_name [$inst getName] $inst
  }
}

if {[dict size $by_name] == 0} {
  return
}

# Name order keeps the banks, ways and rows of one array together
set macros {}
foreach name [lsort -dictionary [dict keys $by_name]] {
  lappend macros [dict get $by_name $name]
}

set master [[lindex $macros 0] getMaster]
foreach inst $macros {
  if {[[$inst getMaster] getName] ne [$master getName]} {
    error "macro_columns: [$inst getName] is not a [$master getName]"
  }
}

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------
set width       [$master getWidth]
set height      [$master getHeight]
set gap_y       [expr {round(2 * $halo_y * $dbu)}]
set channel_min [expr {round(2 * $halo_x * $dbu)}]

set core_width  [$core dx]
set core_height [$core dy]

set step_y   [expr {(($height + $gap_y + $grid_y - 1) / $grid_y) * $grid_y}]
set rows_fit [expr {($core_height - $height) / $step_y + 1}]
if {$rows_fit < 1} {
  error "macro_columns: a [$master getName] column does not fit the core height"
}

set columns [expr {([llength $macros] + $rows_fit - 1) / $rows_fit}]
set rows    [expr {([llength $macros] + $columns - 1) / $columns}]
set pitch   [expr {$core_width / $columns}]

if {$pitch - $width < $channel_min} {
  error [format "macro_columns: %d columns leave %.2f um channels, under %.2f um" \
           $columns [expr {double($pitch - $width) / $dbu}] \
           [expr {double($channel_min) / $dbu}]]
}

set stack  [expr {($rows - 1) * $step_y + $height}]
set bottom [expr {[$core yMin] + ($core_height - $stack) / 2}]
set bottom [expr {($bottom / $grid_y) * $grid_y}]
if {$bottom < [$core yMin]} {
  incr bottom $grid_y
}
if {$bottom + $stack > [$core yMax]} {
  error "macro_columns: $rows rows on the placement grid overrun the core height"
}

puts [format "macro_columns: %d macros in %d columns of %d, %.2f um channels" \
        [llength $macros] $columns $rows [expr {double($pitch - $width) / $dbu}]]

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# Each macro sits at the right of its slot in R0, so its pins on the left edge
# face the channel and the back of the next column faces away from them.
set index 0
foreach inst $macros {
  set column [expr {$index / $rows}]
  set row    [expr {$index % $rows}]

  set x [expr {[$core xMin] + ($column + 1) * $pitch - $width}]
  set x [expr {(($x - $offset_x) / $grid_x) * $grid_x + $offset_x}]
  set y [expr {$bottom + $row * $step_y}]

  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr index
}
