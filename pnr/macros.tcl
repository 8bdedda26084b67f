# SRAM macro placement for hn at the layout sizes

# Macro groups by instance name
set data0  {u_core\.u_slc_data\.gen_bank\[0\]\..*u_macro}
set data1  {u_core\.u_slc_data\.gen_bank\[1\]\..*u_macro}
set tags   {u_core\.u_lookup\.u_slc_tags\..*u_macro}
set filter {u_core\.u_lookup\.gen_filter\..*u_macro}
set queue0 {u_core\.u_mem_port\.gen_bank\[0\]\..*u_macro}
set queue1 {u_core\.u_mem_port\.gen_bank\[1\]\..*u_macro}

# Cell band on the pin side of every row, and the gap to the core edge, in um
set band 250.0
set edge 5.0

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

proc row_height {names} {
  set height 0.0
  foreach name $names {
    set height [expr {max($height, [lindex [macro_size $name] 1])}]
  }
  return $height
}

# Spread one row evenly across the core width, with equal gaps at the ends.
# The pin edges of a row line up at pin_y, on the macros' bottom edge in R0
# and on their top edge in MX.
proc place_row {names pin_y orientation} {
  lassign [ord::get_core_area] core_lx core_ly core_ux core_uy
  set total 0.0
  foreach name $names {
    set total [expr {$total + [lindex [macro_size $name] 0]}]
  }
  set gap [expr {($core_ux - $core_lx - $total) / ([llength $names] + 1)}]
  set halo [lindex $::env(MACRO_PLACE_HALO) 0]
  if {$gap < 2 * $halo} {
    error "macro row of [llength $names] is [format %.1f $total] um wide, too wide for the core"
  }
  set x [expr {$core_lx + $gap}]
  foreach name $names {
    lassign [macro_size $name] width height
    set y [expr {$orientation eq "MX" ? $pin_y - $height : $pin_y}]
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    set x [expr {$x + $width + $gap}]
  }
}

set data0_names  [macros_matching $data0]
set data1_names  [macros_matching $data1]
set tag_names    [macros_matching $tags]
set filter_names [macros_matching $filter]
set queue0_names [macros_matching $queue0]
set queue1_names [macros_matching $queue1]
foreach {group count} [list data0_names 8 data1_names 8 tag_names 8 filter_names 9 \
                           queue0_names 16 queue1_names 16] {
  if {[llength [set $group]] != $count} {
    error "expected $count macros in $group, found [llength [set $group]]"
  }
}

# Rows from the die edge inwards. Every row turns its pin edge towards the
# core and has a cell band on that side, and the cells of a band reach the
# core through the gaps of the rows further in. The two-port rows hold seven
# macros each, which leaves gaps of about 230 um for those wires.
set top_rows [list \
  $data0_names \
  [lrange $tag_names 0 6] \
  [concat [lrange $tag_names 7 7] [lrange $filter_names 0 5]] \
  [concat [lrange $filter_names 6 8] [lrange $queue1_names 12 15]] \
  [lrange $queue1_names 5 11]]
set bottom_rows [list \
  $data1_names \
  [lrange $queue0_names 0 6] \
  [lrange $queue0_names 7 13] \
  [concat [lrange $queue0_names 14 15] [lrange $queue1_names 0 4]]]

lassign [ord::get_core_area] core_lx core_ly core_ux core_uy

# Top rows unflipped, pins down
set y [expr {$core_uy - $edge}]
foreach row $top_rows {
  set pin_y [expr {$y - [row_height $row]}]
  place_row $row $pin_y R0
  set y [expr {$pin_y - $band}]
}

# Bottom rows flipped, pins up
set y [expr {$core_ly + $edge}]
foreach row $bottom_rows {
  set pin_y [expr {$y + [row_height $row]}]
  place_row $row $pin_y MX
  set y [expr {$pin_y + $band}]
}

# Every macro fixed
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {![$inst isPlaced]} {
      error "macro [$inst getName] was not placed"
    }
    $inst setPlacementStatus FIRM
  }
}
