# =============================================================================
# macro_place.tcl : SRAM macros in rows, pins toward the core
# =============================================================================

# Every signal pin of the SRAM macros is on Metal2 along one long edge, and the
# macro blocks Metal1 to Metal4. Stacked macros with a pin edge facing the next
# macro leave every pin in a narrow channel whose wires can only leave sideways,
# so macros are placed in rows along the bottom and top of the core with the
# pin edge toward the standard cells, and the rest in rows across the middle.

# The flow sources this file in the scope of its own macro placement script,
# so the work is done in procedures to leave its variables untouched.

# Down to the grid, or up with a non-zero round
proc nsk_snap {value origin step {round 0}} {
  return [expr {$origin + (($value - $origin + $round) / $step) * $step}]
}

# Lower edge of every row, in the order of the rows. Row 0 sits on the bottom
# of the core and is mirrored so that its pins face up. Row 1 sits on the top,
# and further rows are spread between the two, from bottom to top in their
# order, with at least the gap of two halos between neighbouring rows.
proc nsk_row_positions {heights bottom top origin step gap dbu} {
  set count [llength $heights]
  set stack [list 0]
  for {set index 2} {$index < $count} {incr index} {
    lappend stack $index
  }
  if {$count > 1} {
    lappend stack 1
  }

  # Rows packed from the bottom, the least height they can take
  set lowest [list [nsk_snap $bottom $origin $step [expr {$step - 1}]]]
  for {set position 1} {$position < $count} {incr position} {
    set below [lindex $stack [expr {$position - 1}]]
    set edge [expr {[lindex $lowest end] + [lindex $heights $below] + $gap}]
    lappend lowest [nsk_snap $edge $origin $step [expr {$step - 1}]]
  }
  set last [lindex $stack end]
  if {[lindex $lowest end] + [lindex $heights $last] > $top} {
    set halo [expr {$bottom - $origin}]
    set needed [expr {[lindex $lowest end] + [lindex $heights $last] + $halo - $origin}]
    set available [expr {$top + $halo - $origin}]
    error [format "macro_place: the macro rows with their halos need a core\
      height of %.2f um (%d rows), the core is %.2f um high" \
      [expr {$needed / double($dbu)}] $count [expr {$available / double($dbu)}]]
  }

  # Centred at even steps between the bottom and top rows
  set positions [list [lindex $lowest 0]]
  if {$count > 1} {
    lappend positions [nsk_snap [expr {$top - [lindex $heights 1]}] $origin $step]
  }
  for {set index 2} {$index < $count} {incr index} {
    set height [lindex $heights $index]
    set span [expr {$top - $bottom - 2 * $height}]
    set y [expr {$bottom + $height + ($index - 1) * $span / ($count - 1) - $height / 2}]
    lappend positions [nsk_snap $y $origin $step]
  }
  set clear 1
  for {set position 1} {$position < $count} {incr position} {
    set below [lindex $stack [expr {$position - 1}]]
    set above [lindex $stack $position]
    if {[lindex $positions $above] < [lindex $positions $below] + [lindex $heights $below] + $gap} {
      set clear 0
    }
  }
  if {$clear} {
    return $positions
  }

  # Same gaps between all rows
  # The centred positions take no account of the heights of the other rows
  # and overlap when there are many tall rows, so the height left over is
  # then shared equally among the gaps, in whole site rows.
  set spare [expr {([lindex $positions 1] - [lindex $lowest end]) / $step}]
  for {set position 1} {$position < $count - 1} {incr position} {
    lset positions [lindex $stack $position] [expr {[lindex $lowest $position] + \
      $step * ($spare * $position / ($count - 1))}]
  }
  return $positions
}

proc nsk_place_macros {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set site [[lindex [$block getRows] 0] getSite]
  set site_width [$site getWidth]
  set row_height [$site getHeight]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [expr {round($halo_x * $dbu)}]
  set halo_y [expr {round($halo_y * $dbu)}]

  set left [expr {[$core xMin] + $halo_x}]
  set right [expr {[$core xMax] - $halo_x}]
  set bottom [expr {[$core yMin] + $halo_y}]
  set top [expr {[$core yMax] - $halo_y}]

  # Widest first, then by name (lsort is stable), so that a build always gets
  # the same rows
  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros [list [[$inst getMaster] getWidth] [$inst getName] $inst]
    }
  }
  set macros [lsort -index 1 $macros]
  set macros [lsort -integer -decreasing -index 0 $macros]

  # Every macro blocks both vertical layers, so a middle row that filled the
  # core would leave only the halo gaps for every wire between the halves.
  # A middle row therefore keeps two fifths of the core width free. The
  # bottom and top rows sit on the core edge and may fill it.
  set full [expr {$right - $left}]
  set middle [expr {$full - 2 * $full / 5}]

  # Rows by first fit, with the halos of neighbouring macros side by side
  set rows {}
  foreach entry $macros {
    lassign $entry width name inst
    set placed 0
    for {set index 0} {$index < [llength $rows]} {incr index} {
      set row [lindex $rows $index]
      set used [expr {[dict get $row used] + 2 * $halo_x + $width}]
      set limit [expr {$index < 2 ? $full : $middle}]
      if {$used <= $limit} {
        dict set row used $used
        dict lappend row insts $inst
        lset rows $index $row
        set placed 1
        break
      }
    }
    if {!$placed} {
      # Only the bottom and top rows may be as wide as the core
      if {[llength $rows] >= 2 && $width > $middle} {
        error "macro_place: $name is wider than a middle row"
      }
      if {$width > $full} {
        error "macro_place: $name is wider than the core"
      }
      lappend rows [dict create used $width insts [list $inst]]
    }
  }

  # Row heights
  set heights {}
  foreach row $rows {
    set height 0
    foreach inst [dict get $row insts] {
      set height [expr {max($height, [[$inst getMaster] getHeight])}]
    }
    lappend heights $height
  }
  set positions [nsk_row_positions $heights $bottom $top [$core yMin] $row_height \
    [expr {2 * $halo_y}] $dbu]

  # Placement
  set count [llength $rows]
  for {set index 0} {$index < $count} {incr index} {
    set row [lindex $rows $index]
    set insts [dict get $row insts]
    set y [lindex $positions $index]
    set orient [expr {$index == 0 ? "MX" : "R0"}]

    # One macro is centred, more are spread from edge to edge of the row
    set widths 0
    foreach inst $insts {
      incr widths [[$inst getMaster] getWidth]
    }
    set number [llength $insts]
    if {$number == 1} {
      set x [expr {($left + $right - $widths) / 2}]
      set gap 0
    } else {
      set x $left
      set gap [expr {($right - $left - $widths) / ($number - 1)}]
    }

    foreach inst $insts {
      set location [list [expr {[nsk_snap $x [$core xMin] $site_width] / double($dbu)}] \
        [expr {$y / double($dbu)}]]
      place_macro -macro_name [$inst getName] -location $location -orientation $orient
      puts "macro_place: [$inst getName] $orient at $location"
      set x [expr {$x + [[$inst getMaster] getWidth] + $gap}]
    }
  }
}

nsk_place_macros
