# Window buffer return before the next release of the same basis
# Bounded check only, depth 20, with any release spacing the commit side
# might use.

[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DKAO_RELEASE_CHECK kao_pkg.sv kao_shift.sv kao_window_patch.sv kao_window_store.sv kao_window.sv kao_window_props.sv --top kao_window_props
prep -top kao_window_props

[files]
rtl/kao_pkg.sv
rtl/kao_shift.sv
rtl/kao_window_patch.sv
rtl/kao_window_store.sv
rtl/kao_window.sv
rtl/kao_assert.svh
formal/kao_window_props.sv
