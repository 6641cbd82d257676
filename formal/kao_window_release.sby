# Window buffer return before the next release of the same basis, with any
# release spacing the commit side might use, proved by k-induction at depth 3
# with the same invariants. The lanes are cut to 2 as in the window proof.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DKAO_LANES=2 -DKAO_RELEASE_CHECK kao_pkg.sv kao_shift.sv kao_window_patch.sv kao_window_store.sv kao_window.sv kao_window_props.sv --top kao_window_props
prep -top kao_window_props

[files]
rtl/kao_pkg.sv
rtl/kao_shift.sv
rtl/kao_window_patch.sv
rtl/kao_window_store.sv
rtl/kao_window.sv
rtl/kao_assert.svh
formal/kao_window_props.sv
