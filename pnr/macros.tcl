# SRAM macro placement for hn at the layout sizes

# Macro groups by instance name
set data0   {u_core\.u_slc_data\.gen_bank\[0\]\..*u_macro}
set data1   {u_core\.u_slc_data\.gen_bank\[1\]\..*u_macro}
set tags    {u_core\.u_lookup\.u_slc_tags\..*u_macro}
set filter  {u_core\.u_lookup\.gen_filter\..*u_macro}

# Cell band between an outer and an inner row, in um
set band 250.0

# Names are matched without the escapes that the netlist put before brackets
proc macros_matching {pattern} {
  set names {}
  foreach inst [[ord::get_db_block] getInsts] {
    set plain [string map {\\ {}} [$inst getName]]
    if {[[$inst getMaster] isBlock] && [regexp "^$pattern\$" $plain]} {
      lappend names [$inst getName]
    }
  }
  return [lsort -dictionary $names]
}

proc macro_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] [expr {double([$master getHeight]) / $dbu}]]
}

# Spread one row evenly across the core width, with equal gaps at the ends
proc place_row {names y orientation} {
  lassign [ord::get_core_area] core_lx core_ly core_ux core_uy
  set total 0.0
  foreach name $names {
    set total [expr {$total + [lindex [macro_size $name] 0]}]
  }
  set gap [expr {($core_ux - $core_lx - $total) / ([llength $names] + 1)}]
  if {$gap < 0} {
    error "macro row of [llength $names] is [format %.1f $total] um wide, wider than the core"
  }
  set x [expr {$core_lx + $gap}]
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    set x [expr {$x + [lindex [macro_size $name] 0] + $gap}]
  }
}

set data0_names  [macros_matching $data0]
set data1_names  [macros_matching $data1]
set tag_names    [macros_matching $tags]
set filter_names [macros_matching $filter]
foreach {group count} [list data0_names 8 data1_names 8 tag_names 4 filter_names 6] {
  if {[llength [set $group]] != $count} {
    error "expected $count macros in $group, found [llength [set $group]]"
  }
}

# Every row faces its pin edge (the bottom edge of an unflipped macro) towards
# the core. The inner rows leave gaps between their macros, through which the
# cells in the band behind them reach the core.
lassign [ord::get_core_area] core_lx core_ly core_ux core_uy
lassign [macro_size [lindex $data0_names 0]] width height
set edge 5.0

# Bank 0 and half of the tags and filter at the top
set top_outer [lrange $data0_names 0 5]
set top_inner [concat [lrange $data0_names 6 7] [lrange $tag_names 0 1] [lrange $filter_names 0 2]]
set outer_y [expr {$core_uy - $edge - $height}]
place_row $top_outer $outer_y R0
place_row $top_inner [expr {$outer_y - $band - $height}] R0

# Bank 1 and the other halves at the bottom, flipped so the pins face up
set bottom_outer [lrange $data1_names 0 5]
set bottom_inner [concat [lrange $data1_names 6 7] [lrange $tag_names 2 3] [lrange $filter_names 3 5]]
set outer_y [expr {$core_ly + $edge}]
place_row $bottom_outer $outer_y MX
place_row $bottom_inner [expr {$outer_y + $height + $band}] MX

# Every macro fixed
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {![$inst isPlaced]} {
      error "macro [$inst getName] was not placed"
    }
    $inst setPlacementStatus FIRM
  }
}
