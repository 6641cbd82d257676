# External flop latency of a unit layout

# Bracket clk_ext by the built tree
# A unit laid out on its own faces flops of the neighbouring units, which sit
# anywhere on the same tree as its own flops. clk_ext therefore takes the
# earliest clock arrival of any sink at either corner as its early latency and
# the latest as its late one, so that repair sees the neighbour that launches
# last and captures first.
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement
set sinks [all_registers -clock clk -clock_pins]
if {[llength $sinks] == 0} {
  set early 0.0
  set late 0.0
  set note "no register on clk, so clk_ext sits at the clock port"
} else {
  set early ""
  set late ""
  foreach sink $sinks {
    set arrival_early [get_property $sink arrival_min_rise]
    set arrival_late [get_property $sink arrival_max_rise]
    if {![string is double -strict $arrival_early] || ![string is double -strict $arrival_late]} {
      error "kao_cts_latency: no clock arrival at [get_full_name $sink]"
    }
    if {$early eq "" || $arrival_early < $early} {
      set early $arrival_early
    }
    if {$late eq "" || $arrival_late > $late} {
      set late $arrival_late
    }
  }
  set note "the earliest and latest clock arrival over [llength $sinks] sinks at both corners"
}
puts [format "kao_cts_latency: clk_ext source latency %.1f to %.1f ps, %s" $early $late $note]

# Set the two latencies as separate commands
# OpenSTA rejects -early and -late in one set_clock_latency.
set_clock_latency -source -early $early [get_clocks clk_ext]
set_clock_latency -source -late $late [get_clocks clk_ext]

# Repair timing with the external flops in place
# The flow's own repair after clock tree synthesis is skipped for a unit,
# because it would run before these latencies are set.
repair_timing_helper
set result [catch { detailed_placement } message]
if {$result != 0} {
  error "kao_cts_latency: detailed placement failed after repair: $message"
}
check_placement -verbose
