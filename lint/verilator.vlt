`verilator_config

// Assertions sample rst_ni in "disable iff", which Verilator counts as a
// synchronous use of the asynchronous reset. The flops themselves never use
// rst_ni synchronously, so the warning carries no information here.
lint_off -rule SYNCASYNCNET

// The ASAP7 macro stubs are empty blackboxes for synthesis, so their pins
// are unused or undriven by construction.
lint_off -rule UNUSEDSIGNAL -file "*rtl/asap7/*"
lint_off -rule UNDRIVEN -file "*rtl/asap7/*"

// The package holds constants for every unit, and a build of one unit uses
// only a few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/kao_pkg.sv"

// A context's basis is its lowest bit, so the basis function reads only that
// bit of its argument in builds of more than one block.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kao_pkg.sv" -match "*'ctx'*"

// A unit package holds the constants of every module of its unit, and a
// build of a RAM shape alone uses none of them.
lint_off -rule UNUSEDPARAM -file "*rtl/kao_*_pkg.sv"
