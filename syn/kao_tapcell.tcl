# kaolin-bpd ASAP7 rows and tap cells

# Drop row segments narrower than two core M5 strap pitches
# A shorter segment between a macro halo and another macro or the core edge can
# miss every M5 strap, and its M1 and M2 rails then reach no supply.
set kao_row_min_width [expr {2 * 5.4}]

puts "Tap and end cap cell insertion"
puts "  Tap cell          : $::env(TAP_CELL_NAME)"
puts "  Halo around macro : $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
puts "  Shortest row      : $kao_row_min_width"

tapcell \
  -distance 25 \
  -tapcell_master "$::env(TAP_CELL_NAME)" \
  -endcap_master "$::env(TAP_CELL_NAME)" \
  -halo_width_x $::env(MACRO_ROWS_HALO_X) \
  -halo_width_y $::env(MACRO_ROWS_HALO_Y) \
  -row_min_width $kao_row_min_width
