# Worst paths and port delays

set corner $::env(CORNERS)
set port_report $::env(REPORTS_DIR)/ports_${corner}.rpt

# Remove the port report of an earlier run
# The make rule removes only the path reports, and a run that stops early must
# not leave an old port report behind to be read as its own.
file delete $port_report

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
