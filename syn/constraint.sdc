# kaolin-bpd timing constraints

# Clock
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk_i]

# Input and output budgets
# Every port but the clock gets a late budget of a fifth of the period and an
# early budget of a twentieth.
set io_max [expr {$clk_period * 0.20}]
set io_min [expr {$clk_period * 0.05}]

# Launch flops outside the block
# The flops that drive the input ports hang on the same clock tree as the
# block's own flops, so they launch no earlier than the smallest insertion delay
# of that tree. The early input budget adds that delay, which an ideal port clock
# would otherwise charge to every input hold path once the tree is built. The
# value is below the smallest insertion delay of the 1-lane layout at the fast
# corner. The late budgets and the output budgets are left as they are.
set tree_insertion_min 150
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min [expr {$io_min + $tree_insertion_min}] -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Reset port
# Assertion of rst_ni is asynchronous and its release is synchronized in
# kao_reset_sync, so no path from the port is timed. The synchronized reset
# is timed from the synchronizer flops.
set_false_path -from [get_ports rst_ni]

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
