# kaolin-bpd power grid check on the floorplan

# Check the shapes of both supply nets
# Standard cells are not placed yet, so only the taps and end caps show
# whether each row reaches a strap.
foreach net {VDD VSS} {
  puts "Power grid check of $net"
  check_power_grid -net $net -floorplanning
}
