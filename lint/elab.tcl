# Elaboration check

set top $::env(KAO_ELAB_TOP)
set parameters {}
if {[info exists ::env(KAO_ELAB_PARAMS)]} {
  foreach assignment [split $::env(KAO_ELAB_PARAMS) ","] {
    if {$assignment ne ""} {
      lappend parameters -G $assignment
    }
  }
}

# Pick a reduced lane count
set defines {}
if {[info exists ::env(KAO_ELAB_LANES)] && $::env(KAO_ELAB_LANES) ne ""} {
  lappend defines -DKAO_LANES=$::env(KAO_ELAB_LANES)
}

# Pick the block count
if {[info exists ::env(KAO_ELAB_BLOCKS)] && $::env(KAO_ELAB_BLOCKS) ne ""} {
  lappend defines -DKAO_BLOCKS=$::env(KAO_ELAB_BLOCKS)
}

# Read the synthesis build
yosys log "KAO-ELAB section read $top $parameters $defines"
yosys read_slang --keep-hierarchy -DSYNTHESIS -DYOSYS -DKAO_ASAP7 {*}$defines \
  -f rtl/kao_syn.f -f rtl/asap7/kao_asap7.f --top $top {*}$parameters

# Elaborate and lower processes
yosys log "KAO-ELAB section hierarchy"
yosys hierarchy -check -top $top
yosys proc

# List latch bits per module before flattening
yosys log "KAO-ELAB section latches"
yosys select -list {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$_DLATCH_*} {t:$_DLATCHSR_*} {t:$_SR_*}

# Gather memories so that their size shows in the netlist
yosys memory_collect
yosys flatten

# Write buffers and memories for the undriven-net and memory scans
# Only these cells are written, because the whole flat netlist runs to
# hundreds of megabytes of JSON.
if {[info exists ::env(KAO_ELAB_NETLIST)]} {
  yosys log "KAO-ELAB section netlist"
  yosys design -save flat
  yosys delete {t:*} {t:$buf} %d {t:$pos} %d {t:$mem_v2} %d
  yosys setattr -set keep 1 {t:$buf} {t:$pos} {t:$mem_v2}
  yosys opt_clean
  yosys write_json $::env(KAO_ELAB_NETLIST)
  yosys design -load flat
}

# Structural checks on the flat netlist
yosys log "KAO-ELAB section check"
yosys check
yosys log "KAO-ELAB section stat"
yosys stat
yosys log "KAO-ELAB done"
