# SECDED codec at the segment widths of the reduced-lane stores, up to 32 bits:
# every single and double error and the clean word, for any data. The codec
# has no state, so one step is a complete proof.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS kao_pkg.sv kao_secded_enc.sv kao_secded_dec.sv kao_secded_short_props.sv --top kao_secded_short_props
prep -top kao_secded_short_props

[files]
rtl/kao_pkg.sv
rtl/kao_secded_enc.sv
rtl/kao_secded_dec.sv
rtl/kao_assert.svh
formal/kao_secded_short_props.sv
