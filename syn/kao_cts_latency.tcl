# External flop latency of a unit layout

# Measure the smallest insertion delay of the built tree
# A unit laid out on its own faces flops of the neighbouring units, which sit
# on the same tree as its own flops. clk_ext therefore takes the smallest
# insertion delay of this tree at the fast corner, the rule by which the
# constraints fix it for the whole top.
set_propagated_clock [get_clocks clk]
sta::redirect_string_begin
report_clock_latency -clock clk -scene BC -digits 1
set report [sta::redirect_string_end]
set latency ""
set in_rise 0
foreach line [split $report "\n"] {
  if {[string match "*rise -> rise*" $line]} {
    set in_rise 1
  } elseif {$in_rise && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> latency]} {
    break
  }
}

# Put clk_ext at the clock port of a unit without registers
# The clock gate has no tree of its own, because its only clock sink is the
# gating cell next to the port.
if {$latency eq ""} {
  if {[llength [all_registers -clock clk]] != 0} {
    error "kao_cts_latency: no insertion delay of clk at BC in\n$report"
  }
  set latency 0
  puts "kao_cts_latency: clk_ext source latency 0 ps, no register on clk"
} else {
  puts "kao_cts_latency: clk_ext source latency $latency ps, the smallest insertion delay of clk at BC"
}
set_clock_latency -source $latency [get_clocks clk_ext]

# Repair timing with the external flops in place
# The flow's own repair after clock tree synthesis is skipped for a unit,
# because it would run before this latency is set.
estimate_parasitics -placement
repair_timing_helper
set result [catch { detailed_placement } message]
if {$result != 0} {
  error "kao_cts_latency: detailed placement failed after repair: $message"
}
check_placement -verbose
