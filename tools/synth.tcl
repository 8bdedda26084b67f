# Synthesis of one top for the slow corner: gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR [NAME=VALUE ..]
# Libraries, LEF, barred cells and the SDC come from the layout variables of syn/settings.mk.
# SYNTH_HIERARCHICAL=1 keeps every module as a level of the netlist, for reports by unit.
# NUM_CORES sets the threads (2 by default).
# SYNTH_STAGES_DIR keeps the stage files that eqcheck takes as hints.

lassign $argv top file_list out_dir
set params [lrange $argv 3 end]

foreach name {SLOW_LIB_FILES ADDITIONAL_SLOW_LIBS TECH_LEF SC_LEF ADDITIONAL_LEFS DONT_USE_CELLS SDC_FILE} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "ERROR: $name is not set"
    exit 1
  }
}

# Standard cells first, since the first library sets the units
read_liberty {*}$::env(SLOW_LIB_FILES)
read_liberty {*}$::env(ADDITIONAL_SLOW_LIBS)
set_dont_use $::env(DONT_USE_CELLS)
read_lef $::env(TECH_LEF) $::env(SC_LEF) {*}$::env(ADDITIONAL_LEFS)

# File list: +incdir+ lines and source files
set list_file [open $file_list r]
set includes {}
set sources {}
foreach line [split [read $list_file] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> folder]} {
    lappend includes -include $folder
  } else {
    lappend sources $line
  }
}
close $list_file

set parameter_words {}
foreach param $params {
  lappend parameter_words -parameter $param
}

# Logic is still optimized across the kept borders
if {[info exists ::env(SYNTH_HIERARCHICAL)] && $::env(SYNTH_HIERARCHICAL) == 1} {
  set_keep_hierarchy -all -across
}

read_rtl -top $top {*}$includes -define SLH_IHP_SRAM {*}$parameter_words {*}$sources
set_design_rules -same_polarity
set thread_count 2
if {[info exists ::env(NUM_CORES)] && [string is integer -strict $::env(NUM_CORES)]} {
  set thread_count $::env(NUM_CORES)
}
set_thread_count $thread_count
read_sdc $::env(SDC_FILE)

# Buffer trees on wide data nets
# By default gatesyn leaves nets with many data pins to the layout, so an SRAM
# address could stay on one small gate with 16 macros behind it. pin_trees 4
# makes it build those trees against the SDC's transition and fan-out limits,
# and hand_over 0 keeps them in the netlist, because syn/sta.tcl times the
# netlist as written.
set_layout_estimate -figures {pin_trees 4 hand_over 0}

set stage_words {}
if {[info exists ::env(SYNTH_STAGES_DIR)] && $::env(SYNTH_STAGES_DIR) ne ""} {
  file mkdir $::env(SYNTH_STAGES_DIR)
  set stage_words [list -stages $::env(SYNTH_STAGES_DIR)]
}
synthesize -effort medium {*}$stage_words

puts "=== results ==="
report_results
puts "=== cells ==="
report_cell_usage
puts "=== estimate ==="
report_estimate -path_count 4

write_netlist $out_dir/$top.v
