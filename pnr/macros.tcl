# SRAM macro rows of a unit along the bottom and top edges of its core

# Rows fill from the two edges inwards, bottom first, in name order, so the
# macros of a bank stay together. Every row turns its pin edge towards the
# centre and has a band on that side. The cells of a band reach the centre
# through the gaps of the rows further in. Where that crowds the gaps, the
# bands between rows are kept mostly free of cells and serve as routing
# channels: a third word of MACRO_ROWS gives the percentage of a band that
# cells may still fill, for the buffers in front of the macro pins.

set edge 5.0

proc macro_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] [expr {double([$master getHeight]) / $dbu}]]
}

# Spread one row evenly across the core width. A row at the bottom is
# mirrored so that its pins, on the macros' bottom edge in R0, face up.
proc place_row {insts y orientation} {
  lassign [ord::get_core_area] core_lx core_ly core_ux core_uy
  set total 0.0
  foreach inst $insts {
    set total [expr {$total + [lindex [macro_size $inst] 0]}]
  }
  set gap [expr {($core_ux - $core_lx - $total) / ([llength $insts] + 1)}]
  set halo [lindex $::env(MACRO_PLACE_HALO) 0]
  if {$gap < 2 * $halo} {
    error "macro row of [llength $insts] is [format %.1f $total] um wide, too wide for the core"
  }
  set x [expr {$core_lx + $gap}]
  foreach inst $insts {
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    set x [expr {$x + [lindex [macro_size $inst] 0] + $gap}]
  }
}

set block [ord::get_db_block]
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set macros {}
foreach name [lsort -dictionary $names] {
  lappend macros [$block findInst $name]
}

if {[llength $macros] > 0} {
  if {![info exists ::env(MACRO_ROWS)] || [llength $::env(MACRO_ROWS)] ni {2 3}} {
    error "[llength $macros] macros but no MACRO_ROWS for this unit"
  }
  lassign $::env(MACRO_ROWS) per_row band channel_fill
  set halo [lindex $::env(MACRO_PLACE_HALO) 1]
  lassign [ord::get_core_area] core_lx core_ly core_ux core_uy
  set bottom [expr {$core_ly + $edge}]
  set top [expr {$core_uy - $edge}]
  set side bottom
  set bands {}
  set bottom_macros $bottom
  set top_macros $top
  for {set first 0} {$first < [llength $macros]} {incr first $per_row} {
    set row [lrange $macros $first [expr {$first + $per_row - 1}]]
    set height 0.0
    foreach inst $row {
      set height [expr {max($height, [lindex [macro_size $inst] 1])}]
    }
    if {$side eq "bottom"} {
      place_row $row $bottom MX
      set bottom_macros [expr {$bottom + $height}]
      set bottom [expr {$bottom + $height + 2 * $halo + $band}]
      lappend bands [list [expr {$bottom_macros + $halo}] [expr {$bottom - $halo}]]
      set side top
    } else {
      place_row $row [expr {$top - $height}] R0
      set top_macros [expr {$top - $height}]
      set top [expr {$top - $height - 2 * $halo - $band}]
      lappend bands [list [expr {$top + $halo}] [expr {$top_macros - $halo}]]
      set side bottom
    }
  }

  # The last row on each side faces the centre, so its band is left open
  if {$channel_fill ne ""} {
    set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
    foreach span [lrange $bands 0 end-2] {
      lassign $span low high
      set blockage [odb::dbBlockage_create [ord::get_db_block] [expr {round($core_lx * $dbu)}] \
        [expr {round($low * $dbu)}] [expr {round($core_ux * $dbu)}] [expr {round($high * $dbu)}]]
      if {$channel_fill > 0} {
        $blockage setMaxDensity $channel_fill
      }
    }
    puts "kept [expr {[llength $bands] - 2}] bands between rows to $channel_fill% cells"
  }
  if {$top_macros - $bottom_macros < 2 * $halo + $band} {
    error "macro rows leave no centre band: the bottom rows reach [format %.1f $bottom_macros] um and the top rows [format %.1f $top_macros] um"
  }
  puts "placed [llength $macros] macros in rows of $per_row, centre band from [format %.1f $bottom_macros] to [format %.1f $top_macros] um"
}
