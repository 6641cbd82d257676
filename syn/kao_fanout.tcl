# Module synthesis for the macro pin fan-out check

yosys -import

set root [file normalize [file join [file dirname [info script]] ..]]
set top $::env(KAO_FANOUT_TOP)
set out $::env(KAO_FANOUT_OUT)
set lanes [expr {[info exists ::env(KAO_FANOUT_LANES)] ? $::env(KAO_FANOUT_LANES) : 64}]
set abc_script [expr {[info exists ::env(KAO_FANOUT_ABC)] ? $::env(KAO_FANOUT_ABC) : "abc_area.script"}]
set blackboxes [expr {[info exists ::env(KAO_FANOUT_BLACKBOX)] ? $::env(KAO_FANOUT_BLACKBOX) : ""}]
file mkdir $out

# Take the slow-corner cells and the macros of the flow
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macros {}
foreach file [split [string trim [exec cat $root/rtl/asap7/kao_asap7.f]] "\n"] {
  set name [file rootname [file tail $file]]
  if {[string match fake* $name]} {
    lappend macros $name
    lappend libs $lib_dir/$name.lib
  }
}
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_liberty -overwrite -setattr liberty_cell -unit_delay -wb -ignore_miss_func -ignore_buses {*}$libs

# Read the synthesis list with the flow's frontend options
set sources {}
set defines {}
foreach line [split [string trim [exec cat $root/rtl/kao_syn.f]] "\n"] {
  if {[string match +define+* $line]} {
    lappend defines -D[string range $line 8 end]
  } elseif {[string match *.sv $line]} {
    lappend sources $root/$line
  }
}
set boxed {}
foreach name [concat $macros $blackboxes] {
  lappend boxed --blackboxed-module $name
}
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top \
  -I$root/rtl {*}$defines -DKAO_LANES=$lanes {*}$boxed {*}$sources
setattr -unset init
hierarchy -check -top $top
opt_clean -purge

# Run the coarse steps, then the merge passes once more
set extra_map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
synth -flatten -run :fine -noabc -extra-map $extra_map
opt -full
tee -o $out/coarse_stat.txt stat
write_json $out/coarse.json

# Map the way the flow does
synth -top $top -run fine: -noabc -extra-map $extra_map
chformal -remove
delete t:\$print
renames -wire
opt -purge
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
dfflibmap {*}$lib_args {*}$dont_use
opt
setundef -zero
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -script $::env(FLOW_HOME)/scripts/$abc_script {*}$lib_args {*}$dont_use -constr $out/abc.constr
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $out/mapped_stat.txt stat {*}$lib_args
write_json $out/mapped.json
write_verilog -nohex -nodec $out/mapped.v
