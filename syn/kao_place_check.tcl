# kaolin-bpd power grid check after placement

# Check that every placed instance reaches both supply nets
foreach net {VDD VSS} {
  puts "Power grid check of $net"
  check_power_grid -net $net
}
