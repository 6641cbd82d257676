# kaolin-bpd timing constraints

# Clock
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk_i]

# External flops
# Reference every port delay to clk_ext, a virtual copy of clk for the flops
# that drive the inputs and take the outputs. Its latency is the smallest
# insertion delay measured on the block's tree (fast corner, 1-lane layout), so
# those flops sit at the start of that tree in the setup and hold checks alike.
# The layout of a unit on its own replaces it after clock tree synthesis by
# the earliest and latest clock arrival of the unit's own tree.
set ext_latency 316.9
create_clock -name clk_ext -period $clk_period
# Give it as source latency, because the flow writes the constraints again
# after clock tree synthesis and keeps no ideal latency once clocks are
# propagated.
set_clock_latency -source $ext_latency [get_clocks clk_ext]

# Ideal tree latency
# Give clk the same latency while it is ideal, so that the port paths see the
# bare budgets before clock tree synthesis. From then on clk is propagated and
# the built tree replaces this latency.
set_clock_latency $ext_latency [get_clocks clk]

# Port budgets
# Every port but the clock gets a late budget of a fifth of the period and an
# early budget of a twentieth, both referenced to clk_ext.
set io_max [expr {$clk_period * 0.20}]
set io_min [expr {$clk_period * 0.05}]
set_input_delay -max $io_max -clock clk_ext [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_ext [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_ext [all_outputs]
set_output_delay -min $io_min -clock clk_ext [all_outputs]

# Reset port
# Assertion of rst_ni is asynchronous and its release is synchronized in
# kao_reset_sync, so no path from the port is timed. The synchronized reset
# is timed from the synchronizer flops. A unit laid out on its own gets the
# synchronized reset at rst_ni, so there the port is timed like any input.
set reset_async [expr {![info exists ::env(DESIGN_NAME)] ||
                       $::env(DESIGN_NAME) in {kao_top kao_reset_sync}}]
if {$reset_async} {
  set_false_path -from [get_ports rst_ni]
}

# Reset pins before placement
# The synchronized reset is one unbuffered net until placement buffers it,
# so its recovery and removal checks mean nothing before then. make synth sets
# KAO_DATA_PINS_ONLY, which must already be set when the flow writes its copy
# of these constraints at the end of synthesis. make pnr leaves it unset, so
# every stage of the layout times the reset pins.
if {[info exists ::env(KAO_DATA_PINS_ONLY)] && $::env(KAO_DATA_PINS_ONLY)} {
  puts "constraint.sdc: reset pins untimed before placement"
  set_false_path -to [all_registers -async_pins]
}
