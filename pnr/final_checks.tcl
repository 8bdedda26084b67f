# Figures of the routed design after the final extraction, for read_layout.py

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

# Cells and area
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller]} {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $signoff "=== design ==="
puts $signoff "cells $cell_count"
puts $signoff "cell_area [format %.1f $cell_area]"
puts $signoff "macros $macro_count"
puts $signoff "macro_area [format %.1f $macro_area]"
puts $signoff "core_area [format %.1f $core_area]"

# Signal nets without wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "=== wiring ==="
puts $signoff "unrouted $unrouted"
puts $signoff "antenna_nets [check_antennas]"
close $signoff

# Timing per corner
# The timer appends its own reports, so each heading is written and closed first.
proc heading {file name} {
  set channel [open $file a]
  puts $channel "=== $name ==="
  close $channel
}

heading $signoff_file "unclocked and unconstrained"
check_setup -unconstrained_endpoints -no_clock -loops -generated_clocks >> $signoff_file
foreach corner {slow fast} {
  foreach {kind delay} {setup max hold min} {
    heading $signoff_file "$kind slack $corner"
    report_checks -scenes $corner -path_delay $delay -format slack_only -digits 3 >> $signoff_file
  }
}
heading $signoff_file end
