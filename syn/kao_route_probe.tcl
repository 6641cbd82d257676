# Detailed routing memory probe

# Set the router threads
puts "kao_route_probe: $::env(KAO_PROBE_THREADS) router threads"
set_thread_count $::env(KAO_PROBE_THREADS)

# Route with the flow's own stage script
source $::env(SCRIPTS_DIR)/detail_route.tcl
