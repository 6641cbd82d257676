# Module timing at the slow corner

set top $::env(KAO_STA_TOP)
set netlist $::env(KAO_STA_NETLIST)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells and the macros
puts "== sta: reading the slow-corner libraries"
foreach lib {asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/$lib
}
foreach lib [glob $lib_dir/fake*.lib] {
  read_liberty $lib
}

# Link the mapped module
puts "== sta: linking $top from $netlist"
read_verilog $netlist
link_design $top

# Constrain an ideal clock with zero port delays
create_clock -name clk -period 1876 [get_ports clk_i]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
set macro_pins [get_pins -of_objects $macros -filter "direction == input"]

# Report the worst path of each class
puts "== sta: register or macro to register"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format full -digits 1
puts "== sta: register to macro pin"
report_checks -path_delay max -from [all_registers -clock_pins] -to $macro_pins -format full -digits 1
puts "== sta: input port to register or macro pin"
report_checks -path_delay max -from [all_inputs] -to [concat [all_registers -data_pins] $macro_pins] \
  -format full -digits 1
puts "== sta: worst endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
