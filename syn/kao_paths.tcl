# Worst paths, port delays and clock bracket

set corner $::env(CORNERS)
set port_report $::env(REPORTS_DIR)/ports_${corner}.rpt
set bracket_report $::env(REPORTS_DIR)/bracket_${corner}.rpt

# Remove the port and bracket reports of an earlier run
# The make rule removes only the path reports, and a run that stops early must
# not leave an old report behind to be read as its own.
file delete $port_report $bracket_report

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(KAO_PATHS_DESIGN) $::env(KAO_PATHS_SDC)

# Read the extracted parasitics of a routed design
if {[info exists ::env(KAO_PATHS_SPEF)] && $::env(KAO_PATHS_SPEF) ne ""} {
  read_spef $::env(KAO_PATHS_SPEF)
}

# Write ten paths per check, one per endpoint, so that one wide bus does not fill the list
foreach kind {max min} {
  set report $::env(REPORTS_DIR)/paths_${kind}_${corner}.rpt
  puts "kao_paths: worst $kind paths at $corner to $report"
  report_checks -path_delay $kind -group_path_count 10 -endpoint_path_count 1 > $report
}

# Collect the port delays as OpenSTA holds them
# The constraints are written back with write_sdc, which names every port on
# its own, and evaluated in a child interpreter whose delay commands record
# the value of each port, limit and edge.
proc port_delays {sdc_file} {
  set reader [interp create]
  $reader eval {
    array set delays {}
    proc unknown {args} {}
    proc get_ports {args} { return [lindex $args end] }
    proc get_clocks {args} { return [lindex $args end] }

    proc record {kind args} {
      global delays
      set edges {rise fall}
      set limits {max min}
      set words {}
      for {set index 0} {$index < [llength $args]} {incr index} {
        set word [lindex $args $index]
        switch -- $word {
          -rise { set edges rise }
          -fall { set edges fall }
          -max { set limits max }
          -min { set limits min }
          -clock - -reference_pin { incr index }
          default {
            if {[string is double -strict $word] || ![string match -* $word]} {
              lappend words $word
            }
          }
        }
      }
      set value [lindex $words 0]
      foreach port [lindex $words end] {
        foreach limit $limits {
          foreach edge $edges {
            set delays($kind,$port,$limit,$edge) $value
          }
        }
      }
    }

    proc set_input_delay {args} { record input {*}$args }
    proc set_output_delay {args} { record output {*}$args }
  }
  $reader eval [list source $sdc_file]
  set delays [$reader eval {array get delays}]
  interp delete $reader
  return $delays
}

# Give the delay of one port and limit over both edges, or none
proc port_delay {delays kind port limit} {
  set values {}
  foreach edge {rise fall} {
    if {![dict exists $delays $kind,$port,$limit,$edge]} {
      return none
    }
    lappend values [dict get $delays $kind,$port,$limit,$edge]
  }
  set pick [expr {$limit eq "max" ? "max" : "min"}]
  return [tcl::mathfunc::$pick {*}$values]
}

# Give the sorted names of a list of ports
proc port_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return [lsort $names]
}

# List the delays of every port
set sdc_copy $::env(REPORTS_DIR)/ports_${corner}.sdc
write_sdc -no_timestamp $sdc_copy
set delays [port_delays $sdc_copy]
set input_ports [port_names [all_inputs -no_clocks]]
set output_ports [port_names [all_outputs]]
set clock_ports {}
foreach port [port_names [all_inputs]] {
  if {$port ni $input_ports} {
    lappend clock_ports $port
  }
}
puts "kao_paths: delays of [llength $input_ports] inputs and [llength $output_ports] outputs\
  at $corner to $port_report"
set out [open $port_report w]
puts $out "Port delays of $::env(DESIGN_NAME) at $corner (ps)"
puts $out "ports [expr {[llength $clock_ports] + [llength $input_ports] + [llength $output_ports]}]\
  clock [llength $clock_ports] input [llength $input_ports] output [llength $output_ports]"
puts $out [format "%-10s %10s %10s  %s" direction max min port]
foreach port $clock_ports {
  puts $out [format "%-10s %10s %10s  %s" clock - - $port]
}
foreach kind {input output} {
  foreach port [set ${kind}_ports] {
    puts $out [format "%-10s %10s %10s  %s" $kind [port_delay $delays $kind $port max] \
                 [port_delay $delays $kind $port min] $port]
  }
}

# Append the ports and endpoints that OpenSTA finds unconstrained
puts $out "check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints"
close $out
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $port_report
set out [open $port_report a]
puts $out "end of report"
close $out

# Give the worst path of one check as slack, status, start and end
proc worst_path {kind} {
  set ends [find_timing_paths -path_delay $kind -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    error "kao_paths: no $kind path to bracket"
  }
  set end [lindex $ends 0]
  set slack [get_property $end slack]
  return [format "%.2f %s from %s to %s" $slack [expr {$slack < 0 ? "VIOLATED" : "MET"}] \
            [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}

# Bracket clk_ext between the earliest and the latest sink of clk
# A flop of a neighbouring unit can sit anywhere on the tree, so clk_ext gets
# the smallest insertion delay as its early latency and the largest as its late
# latency. Setup checks then launch from clk_ext at the late edge and capture at
# the early one, and hold checks the other way round.
if {$::env(DESIGN_NAME) ne "kao_top"} {
  set sinks [all_registers -clock clk -clock_pins]
  if {[llength $sinks] == 0} {
    set early 0.0
    set late 0.0
    set early_sink "none (no register on clk, so clk_ext sits at the clock port)"
    set late_sink $early_sink
  } else {
    set early ""
    set late ""
    foreach sink $sinks {
      set name [get_full_name $sink]
      set rise_early [get_property $sink arrival_min_rise]
      set rise_late [get_property $sink arrival_max_rise]
      if {![string is double -strict $rise_early] || ![string is double -strict $rise_late]} {
        error "kao_paths: no clock arrival at $name"
      }
      if {$early eq "" || $rise_early < $early} {
        set early $rise_early
        set early_sink $name
      }
      if {$late eq "" || $rise_late > $late} {
        set late $rise_late
        set late_sink $name
      }
    }
  }
  set_clock_latency -source -early $early [get_clocks clk_ext]
  set_clock_latency -source -late $late [get_clocks clk_ext]
  puts [format "kao_paths: clk_ext bracketed by %.1f and %.1f ps over %d sinks at %s to %s" \
          $early $late [llength $sinks] $corner $bracket_report]

  # Write the bracket, its worst paths and the ten worst of each check
  set out [open $bracket_report w]
  puts $out "Clock bracket of $::env(DESIGN_NAME) at $corner (ps)"
  puts $out "sinks [llength $sinks]"
  puts $out [format "latency early %.2f late %.2f" $early $late]
  puts $out "early sink $early_sink"
  puts $out "late sink $late_sink"
  puts $out "worst setup [worst_path max]"
  puts $out "worst hold [worst_path min]"
  foreach kind {max min} {
    puts $out "report_checks -path_delay $kind"
    close $out
    report_checks -path_delay $kind -group_path_count 10 -endpoint_path_count 1 >> $bracket_report
    set out [open $bracket_report a]
  }
  puts $out "end of report"
  close $out
}
