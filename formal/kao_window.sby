# Window buffer ownership between hand-over and release, and FIFO use
# Bounded check only, depth 20: k-induction does not close with the
# invariants in the harness, and PDR does not converge within the budget.

[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS kao_pkg.sv kao_shift.sv kao_window_patch.sv kao_window_store.sv kao_window.sv kao_window_props.sv --top kao_window_props
prep -top kao_window_props

[files]
rtl/kao_pkg.sv
rtl/kao_shift.sv
rtl/kao_window_patch.sv
rtl/kao_window_store.sv
rtl/kao_window.sv
rtl/kao_assert.svh
formal/kao_window_props.sv
