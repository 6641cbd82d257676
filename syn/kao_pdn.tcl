# kaolin-bpd ASAP7 power grid

# Global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

# Voltage domain
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Macro grids
# The M5 pitch of the core grid is wider than the 512x8 macro, which can then
# sit between two straps with nothing to connect its M4 pins. Each macro grid
# adds its own M5 straps at half that pitch and ties them up to M6.
foreach {grid orient} {
  CORE_macro_grid_1 {R0 R180 MX MY}
  CORE_macro_grid_2 {R90 R270 MXR90 MYR90}
} {
  define_pdn_grid -name $grid -voltage_domains {CORE} -macro -orient $orient \
    -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_stripe -grid $grid -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.7} \
    -offset {0.300}
  add_pdn_connect -grid $grid -layers {M4 M5}
  add_pdn_connect -grid $grid -layers {M5 M6}
}
