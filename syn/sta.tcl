# Static timing of a synthesized netlist at the slow and fast corners
# sta -no_init -exit syn/sta.tcl, with STA_NETLIST, STA_TOP and the variables of syn/settings.mk set

foreach name {STA_NETLIST STA_TOP STA_WIRE_LOAD SLOW_LIB_FILES FAST_LIB_FILES ADDITIONAL_SLOW_LIBS ADDITIONAL_FAST_LIBS SDC_FILE} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts "ERROR: $name is not set"
    exit 1
  }
}

# Endpoints listed per corner and check for the summary by unit
set unit_endpoints 20000

define_corners slow fast
read_liberty -corner slow {*}$::env(SLOW_LIB_FILES)
foreach lib $::env(ADDITIONAL_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
read_liberty -corner fast {*}$::env(FAST_LIB_FILES)
foreach lib $::env(ADDITIONAL_FAST_LIBS) {
  read_liberty -corner fast $lib
}

read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(SDC_FILE)

# Cells and area by library cell
array set cell_count {}
array set cell_area {}
array set cell_kind {}
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_property $cell liberty_cell]
  if {$lib_cell eq ""} {
    continue
  }
  set name [get_name $lib_cell]
  if {![info exists cell_count($name)]} {
    set cell_count($name) 0
    set cell_area($name) [get_property $lib_cell area]
    set cell_kind($name) [expr {[get_property $lib_cell is_memory] ? "macro" : "cell"}]
  }
  incr cell_count($name)
}
puts "=== cells ==="
foreach name [lsort [array names cell_count]] {
  puts "$cell_kind($name) $name $cell_count($name) [format %.3f [expr {$cell_count($name) * $cell_area($name)}]]"
}

# Wires are not placed yet, so they take the kit's wire load model. Clocks are ideal.
set_wire_load_mode top
set_wire_load_model -name $::env(STA_WIRE_LOAD)

puts "=== unclocked and unconstrained ==="
check_setup -unconstrained_endpoints -no_clock -loops -generated_clocks

foreach corner {slow fast} {
  puts "=== setup slack $corner ==="
  report_checks -scenes $corner -path_delay max -format slack_only -digits 3
  puts "=== hold slack $corner ==="
  report_checks -scenes $corner -path_delay min -format slack_only -digits 3
}

foreach corner {slow fast} {
  puts "=== setup paths $corner ==="
  report_checks -scenes $corner -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout cap slew} -digits 3 -no_line_splits
  puts "=== hold endpoints $corner ==="
  report_checks -scenes $corner -path_delay min -group_path_count 10 -endpoint_path_count 1 -format end -no_line_splits
}
# The worst endpoints of each corner, which the summary sorts by unit
foreach corner {slow fast} {
  puts "=== setup ends $corner ==="
  report_checks -scenes $corner -path_delay max -group_path_count $unit_endpoints -endpoint_path_count 1 -format end -digits 3 -no_line_splits
  puts "=== hold ends $corner ==="
  report_checks -scenes $corner -path_delay min -group_path_count $unit_endpoints -endpoint_path_count 1 -format end -digits 3 -no_line_splits
}
# Macro input transition
# The kit's SRAM macros take at most 0.5952 ns of transition on every input,
# and their setup time grows with it, so a slow address or enable net is a
# design rule fault even where setup is met. The slew is the worst of both
# corners.
set macro_max_transition 0.5952
set macro_worst_slew 0.0
set macro_worst_pin none
set macro_pins_over {}
foreach pin [get_pins -of_objects [get_cells -hierarchical * -filter "is_memory==1"] -filter "direction==input"] {
  if {[get_property $pin is_clock]} {
    continue
  }
  set slew [get_property $pin slew_max]
  if {$slew > $macro_max_transition} {
    lappend macro_pins_over [list [get_full_name $pin] $slew]
  }
  if {$slew > $macro_worst_slew} {
    set macro_worst_slew $slew
    set macro_worst_pin [get_full_name $pin]
  }
}
puts "=== macro input slew ==="
puts "limit $macro_max_transition"
puts "worst $macro_worst_pin [format %.3f $macro_worst_slew]"
puts "over [llength $macro_pins_over]"
foreach entry [lsort -real -decreasing -index 1 $macro_pins_over] {
  puts "pin [lindex $entry 0] [format %.3f [lindex $entry 1]]"
}

# Ports take 60% of the period by the SDC's budgets, so the paths inside are listed apart
puts "=== internal paths slow ==="
report_checks -scenes slow -path_delay max -from [all_registers -clock_pins] -group_path_count 10 -endpoint_path_count 1 -digits 3 -no_line_splits
puts "=== end ==="
