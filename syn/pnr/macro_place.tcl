# SHELVES
# Macros sit in shelves along the top and bottom of the core with their pins
# facing the logic in the middle: R0 on top, where the pins are at the lower
# edge, and MX below. The DTCM banks take the inner shelves first, next to the
# logic that holds the core's read ports, and the remaining macros go to the
# outer shelves at the core edge, across a channel from the inner ones.
set channel 60.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set core_width [expr {$core_ux - $core_lx}]

proc macro_width {inst} {
  return [expr {[[$inst getMaster] getWidth] / double($::dbu)}]
}

proc macro_height {inst} {
  return [expr {[[$inst getMaster] getHeight] / double($::dbu)}]
}

# DTCM banks in bank order, the rest tallest first
set banks {}
set others {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[regexp {^u_dmem\.gen_bank\\?\[([0-9]+)\\?\]} [$inst getName] -> index]} {
    lappend banks [list $index $inst]
  } else {
    lappend others [list [macro_height $inst] $inst]
  }
}
set banks [lmap entry [lsort -integer -index 0 $banks] {lindex $entry 1}]
set others [lmap entry [lsort -real -decreasing -index 0 $others] {lindex $entry 1}]

# A shelf takes a macro while the macros and a channel on each side fit
set shelves [dict create top_inner {} bottom_inner {} top_outer {} bottom_outer {}]

proc shelf_fits {shelf inst} {
  set used $::channel
  foreach placed [dict get $::shelves $shelf] {
    set used [expr {$used + [macro_width $placed] + $::channel}]
  }
  return [expr {$used + [macro_width $inst] + $::channel <= $::core_width}]
}

proc shelve {inst order} {
  foreach shelf $order {
    if {[shelf_fits $shelf $inst]} {
      dict lappend ::shelves $shelf $inst
      return
    }
  }
  error "macro_place.tcl: no shelf has room for [$inst getName]"
}

foreach inst $others {
  shelve $inst {top_outer bottom_outer}
}
set inner_order {top_inner bottom_inner}
foreach inst $banks {
  shelve $inst [concat $inner_order {bottom_outer top_outer}]
  set inner_order [lreverse $inner_order]
}

proc shelf_height {shelf} {
  set height 0.0
  foreach inst [dict get $::shelves $shelf] {
    set height [expr {max($height, [macro_height $inst])}]
  }
  return $height
}

# PLACEMENT
# The spare width of a shelf is shared out as equal channels between macros
proc place_shelf {shelf edge orientation} {
  set insts [dict get $::shelves $shelf]
  if {[llength $insts] == 0} {
    return
  }
  set widths 0.0
  foreach inst $insts {
    set widths [expr {$widths + [macro_width $inst]}]
  }
  set gap [expr {($::core_width - $widths) / ([llength $insts] + 1)}]
  set x [expr {$::core_lx + $gap}]
  foreach inst $insts {
    if {$orientation eq "R0"} {
      set y [expr {$edge - [macro_height $inst]}]
    } else {
      set y $edge
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    $inst setPlacementStatus LOCKED
    puts "macro [$inst getName] $shelf at [format {%.2f %.2f} $x $y] $orientation"
    set x [expr {$x + [macro_width $inst] + $gap}]
  }
}

set top_outer_height [shelf_height top_outer]
set bottom_outer_height [shelf_height bottom_outer]
set top_inner_edge $core_uy
if {$top_outer_height > 0} {
  set top_inner_edge [expr {$core_uy - $top_outer_height - $channel}]
}
set bottom_inner_edge $core_ly
if {$bottom_outer_height > 0} {
  set bottom_inner_edge [expr {$core_ly + $bottom_outer_height + $channel}]
}

place_shelf top_outer $core_uy R0
place_shelf top_inner $top_inner_edge R0
place_shelf bottom_outer $core_ly MX
place_shelf bottom_inner $bottom_inner_edge MX
