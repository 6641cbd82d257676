# Window buffer ownership between hand-over and release, FIFO use, the free
# compare, and no release while the previous buffer of the basis waits to
# return, proved by k-induction at depth 3 with the strengthening invariants
# of the harness. The lanes are cut to 2, because the buffer control does not
# depend on the lane count, and the FIFO keeps its 64 rounds.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DKAO_LANES=2 kao_pkg.sv kao_shift.sv kao_window_patch.sv kao_window_store.sv kao_window.sv kao_window_props.sv --top kao_window_props
prep -top kao_window_props

[files]
rtl/kao_pkg.sv
rtl/kao_shift.sv
rtl/kao_window_patch.sv
rtl/kao_window_store.sv
rtl/kao_window.sv
rtl/kao_assert.svh
formal/kao_window_props.sv
