# Netlist of a layout database

proc fail { message } {
  puts "netlist: FAIL $message"
  exit 1
}

foreach name { KAO_GATE_ODB KAO_GATE_VERILOG } {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    fail "$name is not set"
  }
}
set odb_file $::env(KAO_GATE_ODB)
set verilog_file $::env(KAO_GATE_VERILOG)
if { ![file isfile $odb_file] } {
  fail "$odb_file not found"
}

# Read the layout
if { [catch { read_db $odb_file } message] } {
  fail "read_db: $message"
}
set chip [[ord::get_db] getChip]
if { $chip eq "NULL" || [set block [$chip getBlock]] eq "NULL" } {
  fail "$odb_file holds no block"
}

# Find the physical-only masters
# The rule is the one the flow applies to 6_final.v. It takes the filler, tap,
# end cap and antenna types and every master without a signal pin.
set physical_types { COVER COVER_BUMP RING PAD_SPACER CORE_FEEDTHROUGH CORE_SPACER
  CORE_ANTENNACELL CORE_WELLTAP ENDCAP* }
set removed {}
foreach lib [[ord::get_db] getLibs] {
  foreach master [$lib getMasters] {
    set physical 0
    foreach pattern $physical_types {
      if { [string match $pattern [$master getType]] } {
        set physical 1
      }
    }
    set signal 0
    foreach mterm [$master getMTerms] {
      if { [$mterm getSigType] ni { POWER GROUND } } {
        set signal 1
      }
    }
    if { $physical || !$signal } {
      lappend removed [$master getName]
      set is_removed([$master getName]) 1
    }
  }
}

# Count the instances kept and left out
set kept 0
array set left_out {}
foreach inst [$block getInsts] {
  set name [[$inst getMaster] getName]
  if { [info exists is_removed($name)] } {
    incr left_out($name)
  } else {
    incr kept
  }
}
if { $kept == 0 } {
  fail "no logic instance in $odb_file"
}
puts "netlist: [$block getName] of $odb_file, [llength [$block getInsts]] instances"
foreach name [lsort [array names left_out]] {
  puts "netlist: left out $left_out($name) $name"
}

# Write the netlist through a temporary file
# A write that stops halfway must not leave a netlist that looks complete.
set partial "$verilog_file.partial"
file delete -force $partial
if { [catch { write_verilog -remove_cells $removed $partial } message] } {
  file delete -force $partial
  fail "write_verilog: $message"
}
if { ![file isfile $partial] || [file size $partial] == 0 } {
  fail "write_verilog wrote nothing"
}
file rename -force $partial $verilog_file
puts "netlist: wrote $kept instances to $verilog_file"
exit 0
