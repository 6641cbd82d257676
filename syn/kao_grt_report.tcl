# Timing of the global routing stage at one corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc

# Keep the flow's own report of all corners
set reports $::env(REPORTS_DIR)
set corner $::env(CORNERS)
if {![file exists $reports/5_global_route_flow.rpt]} {
  file copy $reports/5_global_route.rpt $reports/5_global_route_flow.rpt
}

# Rebuild the parasitics from the global routes
read_guides $::env(RESULTS_DIR)/route.guide
set_propagated_clock [all_clocks]
estimate_parasitics -global_routing

# Write the stage report of this corner
report_metrics 5 "global route"
file rename -force $reports/5_global_route.rpt $reports/5_global_route_${corner}.rpt
puts "kao_grt_report: stage report at $corner in $reports/5_global_route_${corner}.rpt"

# Write ten paths per check, one per endpoint
foreach kind {max min} {
  set report $reports/paths_${kind}_${corner}.rpt
  puts "kao_grt_report: worst $kind paths at $corner to $report"
  report_checks -path_delay $kind -group_path_count 10 -endpoint_path_count 1 > $report
}
