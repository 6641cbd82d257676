# kaolin-bpd power grid check after pdngen

# Check both supply nets on the floorplan
# Every tap and end cap sits in a row, so a row whose rails reach no strap
# fails here, long before the final report finds it after routing.
foreach net {VDD VSS} {
  puts "Power grid check of $net"
  check_power_grid -net $net -floorplanning -error_file $::env(REPORTS_DIR)/2_pdn_check_$net.rpt
}
