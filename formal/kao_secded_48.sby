# SECDED codec on a 48-bit segment: every single and double error and the clean
# word, for any data. Each copy of the decoder has its first flip at one code
# bit, and the step count moves the second flip over every code bit and then
# removes it, so the 56 steps cover every pair and are a complete check.

[options]
mode bmc
depth 56

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -G DataWidth=48 kao_pkg.sv kao_secded_enc.sv kao_secded_dec.sv kao_secded_segment_props.sv --top kao_secded_segment_props
prep -top kao_secded_segment_props

[files]
rtl/kao_pkg.sv
rtl/kao_secded_enc.sv
rtl/kao_secded_dec.sv
rtl/kao_assert.svh
formal/kao_secded_segment_props.sv
