# Cells, registers and area by instance of a netlist that keeps its module levels
# sta -no_init -exit syn/units.tcl, with STA_NETLIST, STA_TOP and the variables of syn/settings.mk set

foreach name {STA_NETLIST STA_TOP SLOW_LIB_FILES ADDITIONAL_SLOW_LIBS} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts "ERROR: $name is not set"
    exit 1
  }
}

read_liberty {*}$::env(SLOW_LIB_FILES)
foreach lib $::env(ADDITIONAL_SLOW_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)

array set is_register {}
foreach cell [all_registers -cells] {
  set is_register([get_full_name $cell]) 1
}

array set cell_count {}
array set cell_area {}
array set cell_kind {}
array set level_cells {}
array set level_registers {}
array set level_macros {}
array set level_area {}
array set register_group {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set lib_cell [get_property $cell liberty_cell]
  set name [get_name $lib_cell]
  if {![info exists cell_count($name)]} {
    set cell_count($name) 0
    set cell_area($name) [get_property $lib_cell area]
    set cell_kind($name) [expr {[get_property $lib_cell is_memory] ? "macro" : "cell"}]
  }
  incr cell_count($name)

  # The holding instance is the full name less the cell's own, "." at the top
  set full_name [get_full_name $cell]
  set own_name [get_property $cell name]
  set level [string range $full_name 0 end-[expr {[string length $own_name] + 1}]]
  if {$level eq ""} {
    set level "."
  }
  if {![info exists level_cells($level)]} {
    set level_cells($level) 0
    set level_registers($level) 0
    set level_macros($level) 0
    set level_area($level) 0.0
  }
  set level_area($level) [expr {$level_area($level) + $cell_area($name)}]
  if {$cell_kind($name) eq "macro"} {
    incr level_macros($level)
    continue
  }
  incr level_cells($level)
  if {![info exists is_register($full_name)]} {
    continue
  }
  incr level_registers($level)

  # Registers keep the name of their RTL signal, with the bit and the kind of
  # flip-flop appended
  regsub {\$.*$} $own_name {} signal
  regsub {(\[[0-9]+\])+$} $signal {} signal
  set key "$level $signal"
  if {![info exists register_group($key)]} {
    set register_group($key) 0
  }
  incr register_group($key)
}

puts "=== cells ==="
foreach name [lsort [array names cell_count]] {
  puts "$cell_kind($name) $name $cell_count($name) [format %.3f [expr {$cell_count($name) * $cell_area($name)}]]"
}
puts "=== levels ==="
foreach level [lsort [array names level_cells]] {
  puts "$level $level_cells($level) $level_registers($level) $level_macros($level) [format %.3f $level_area($level)]"
}
puts "=== register groups ==="
foreach key [lsort [array names register_group]] {
  puts "$key $register_group($key)"
}
puts "=== end ==="
