# Round-robin fairness of the sequencer arbiter at 4 requesters, with the
# grant taken or not in any cycle

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -G Requesters=4 kao_sched_arb.sv kao_arb_props.sv --top kao_arb_props
prep -top kao_arb_props

[files]
rtl/kao_sched_arb.sv
rtl/kao_assert.svh
formal/kao_arb_props.sv
