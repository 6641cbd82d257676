# Worst paths of global routing at each corner

# Run as the flow's hook after global routing, while the parasitics of the
# global routes are still in memory. A design read back from 5_1_grt.odb has
# lost them, and read_guides cannot rebuild them.
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    set report $::env(REPORTS_DIR)/grt_paths_${kind}_${corner}.rpt
    puts "kao_grt_report: worst $kind paths at $corner to $report"
    report_checks -path_delay $kind -scenes $corner -group_path_count 10 -endpoint_path_count 1 > $report
  }
}
