# Worst timing paths of one stage

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(KAO_PATHS_DESIGN) $::env(KAO_PATHS_SDC)

# Read the extracted parasitics of a routed design
if {[info exists ::env(KAO_PATHS_SPEF)] && $::env(KAO_PATHS_SPEF) ne ""} {
  read_spef $::env(KAO_PATHS_SPEF)
}

# Write ten paths per check, one per endpoint, so that one wide bus does not fill the list
set corner $::env(CORNERS)
foreach kind {max min} {
  set report $::env(REPORTS_DIR)/paths_${kind}_${corner}.rpt
  puts "kao_paths: worst $kind paths at $corner to $report"
  report_checks -path_delay $kind -group_path_count 10 -endpoint_path_count 1 > $report
}
