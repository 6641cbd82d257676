# Even parity per segment: a clean word is not flagged, and every single error
# in a data or parity bit flags its own segment only, for any data. The module
# has no state, so one step is a complete proof.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS kao_parity.sv kao_parity_props.sv --top kao_parity_props
prep -top kao_parity_props

[files]
rtl/kao_parity.sv
rtl/kao_assert.svh
formal/kao_parity_props.sv
