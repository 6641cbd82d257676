# SECDED codec on a 72-bit word of a 64-bit and an 8-bit segment: the clean
# word, and every single error corrected in its own segment only, for any data.
# The codec has no state, so one step is a complete proof.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS kao_pkg.sv kao_secded_enc.sv kao_secded_dec.sv kao_secded_word_props.sv --top kao_secded_word_props
prep -top kao_secded_word_props

[files]
rtl/kao_pkg.sv
rtl/kao_secded_enc.sv
rtl/kao_secded_dec.sv
rtl/kao_assert.svh
formal/kao_secded_word_props.sv
