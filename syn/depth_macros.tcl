# Depth unit: each RAM FIFO's macros in a row of their own across the core

# Every fakeregfile_32x46 has all of its pins on its left edge, and packed with
# 2 um halos the macros left 4 um gaps for them, which global routing could not
# cross. We give each macro a free channel on its pin side instead, so its wires
# leave through that channel to the cells above and below its row.

set fifo_rows {
  u_grp_payload
  u_late_payload_group
  u_late_payload_rest
  u_out_fifo
  u_blend_group
  u_blend_rest
}

# Room between the core's left and right edges and the ends of a row, for the
# ports on those edges
set edge_margin 25.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
set site [[lindex [$block getRows] 0] getSite]
set site_width [expr {double([$site getWidth]) / $dbu}]
set row_height [expr {double([$site getHeight]) / $dbu}]

# Macros by FIFO and column
set macros [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {^([^.]+)\..*gen_col\\?\[([0-9]+)\\?\]} $name -> fifo column]} {
    error "depth_macros.tcl: no FIFO and column in macro name $name"
  }
  if {[lsearch -exact $fifo_rows $fifo] < 0} {
    error "depth_macros.tcl: macro $name belongs to no row"
  }
  dict lappend macros $fifo [list $column $inst]
}

# Rows
set row_count [llength $fifo_rows]
set row_pitch [expr {($core_uy - $core_ly) / $row_count}]
set row_index 0
foreach fifo $fifo_rows {
  if {![dict exists $macros $fifo]} {
    error "depth_macros.tcl: no macros for $fifo"
  }
  set columns [lsort -integer -index 0 [dict get $macros $fifo]]
  set count [llength $columns]
  set slot [expr {($core_ux - $core_lx - 2 * $edge_margin) / $count}]

  set index 0
  foreach entry $columns {
    set inst [lindex $entry 1]
    set master [$inst getMaster]
    set width [expr {double([$master getWidth]) / $dbu}]
    set height [expr {double([$master getHeight]) / $dbu}]

    # Right-aligned in its slot, so the channel lies on the pin side
    set x [expr {$core_lx + $edge_margin + ($index + 1) * $slot - $width}]
    set y [expr {$core_ly + ($row_index + 0.5) * $row_pitch - $height / 2}]
    set x [expr {$core_lx + floor(($x - $core_lx) / $site_width) * $site_width}]
    set y [expr {$core_ly + floor(($y - $core_ly) / $row_height) * $row_height}]

    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    $inst setPlacementStatus LOCKED
    incr index
  }

  puts [format "depth_macros.tcl: %s, %d macros at y %.2f, %.2f um apart" \
    $fifo $count [expr {$core_ly + ($row_index + 0.5) * $row_pitch}] $slot]
  incr row_index
}
