# Module synthesis for fan-out checks

yosys -import

set top $::env(KAO_FANOUT_TOP)
set out $::env(KAO_FANOUT_OUT)
set flow $::env(FLOW_HOME)
set platform $flow/platforms/asap7/lib/NLDM
set lanes [expr {[info exists ::env(KAO_FANOUT_LANES)] ? $::env(KAO_FANOUT_LANES) : ""}]
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# Unpack the slow-corner cells, because ABC reads no compressed Liberty
set cells {}
foreach group {AO OA INVBUF SIMPLE} {
  set packed [glob $platform/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
  exec zcat $packed > $out/$group.lib
  lappend cells $out/$group.lib
}
set sequential [glob $platform/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
lappend cells $sequential

puts "fanout: $top, reading the cells and the synthesis list"

# Read the cells and the macros named by the wrapper list
set macros {}
set fh [open rtl/asap7/kao_asap7.f]
foreach line [split [read $fh] "\n"] {
  set name [file rootname [file tail $line]]
  if {[string match fake* $name]} {
    lappend macros $name
  }
}
close $fh
set libraries $cells
set blackboxes {}
foreach macro $macros {
  lappend libraries $platform/$macro.lib
  lappend blackboxes --blackboxed-module $macro
}
read_liberty -overwrite -setattr liberty_cell -lib {*}$libraries

# Read the synthesis list as the flow does
set files {}
set defines {}
set fh [open rtl/kao_syn.f]
foreach line [split [read $fh] "\n"] {
  if {[string match *.sv $line]} {
    lappend files $line
  } elseif {[string match +define+* $line]} {
    lappend defines -D[string range $line 8 end]
  }
}
close $fh
if {$lanes ne ""} {
  lappend defines -DKAO_LANES=$lanes
}
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top -I rtl \
  {*}$defines {*}$blackboxes {*}$files
setattr -unset init
hierarchy -check -top $top
opt_clean -purge

# Coarse netlist with its statistics, then bit-level gates for the count
puts "fanout: $top, coarse synthesis"
synth -run :fine
design -save coarse
opt -full
tee -o $out/${top}_coarse_stat.txt stat
setattr -mod -unset keep_hierarchy *
flatten
opt -full
techmap
yosys rename -wire
opt -fast
write_json $out/${top}_coarse.json

# Map the module as the flow maps a kept module, with the area script of ABC
puts "fanout: $top, mapping onto the slow-corner cells"
design -load coarse
setattr -mod -unset keep_hierarchy *
set extra [list -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v]
synth -flatten -run coarse:fine {*}$extra
synth -top $top -run fine: {*}$extra
chformal -remove
delete t:\$print
yosys rename -wire
opt -purge
dfflibmap -liberty $sequential {*}$dont_use
opt
setundef -zero
set fh [open $out/abc.constr w]
puts $fh "set_driving_cell BUFx2_ASAP7_75t_R"
puts $fh "set_load 3.898"
close $fh
set cell_args {}
foreach library $cells {
  lappend cell_args -liberty $library
}
abc -script $flow/scripts/abc_area.script {*}$cell_args {*}$dont_use -D 1876 -constr $out/abc.constr
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
tee -o $out/${top}_stat.txt stat
write_json $out/${top}_mapped.json
write_verilog -noattr -nohex -nodec $out/${top}_mapped.v
puts "fanout: $top, netlists in $out"
