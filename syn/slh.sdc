# Timing constraints of both builds, for synthesis and layout

set clk_port_name clk_i
set clk_period 15.625

# Port budgets in ns
# Every port is registered on the far side by a block on the same clock, so we
# give the neighbour 30% of the period on each side and keep the rest inside.
set input_delay_max  [expr {0.3 * $clk_period}]
set input_delay_min  0.4
set output_delay_max [expr {0.3 * $clk_period}]
set output_delay_min 0.0

create_clock -name core_clock -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup 0.30 [get_clocks core_clock]
set_clock_uncertainty -hold 0.10 [get_clocks core_clock]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.01 [all_outputs]

# Design rules
# The SRAM macros take at most 0.5952 ns of input transition at the slow
# corner. We ask for 0.3 ns on every net and at most 6 loads, because
# synthesis splits a net only by fan-out, and an eight-macro bank net at 0.4 ns
# and 16 loads still reached 0.74 ns with the wire load model of the timing
# before placement.
set_max_transition 0.3 [current_design]
set_max_fanout 6 [current_design]

# Reset pins
# The reset nets stay unbuffered until placement, so their recovery and removal
# checks are left out before it. Set SLH_TIME_RESETS to 1 once the reset tree
# is built to time them too.
if {![info exists ::env(SLH_TIME_RESETS)] || $::env(SLH_TIME_RESETS) != 1} {
  set_false_path -to [all_registers -async_pins]
}
