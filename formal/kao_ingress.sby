# Detector FIFO levels, arrival order and read-back, 8 rounds per basis
# Proved by k-induction at depth 12.

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS kao_pkg.sv kao_ram_1rw.sv kao_secded_enc.sv kao_secded_dec.sv kao_ingress.sv kao_ingress_props.sv --top kao_ingress_props
prep -top kao_ingress_props

[files]
build/formal/small/kao_pkg.sv
rtl/kao_ram_1rw.sv
rtl/kao_secded_enc.sv
rtl/kao_secded_dec.sv
rtl/kao_ingress.sv
rtl/kao_assert.svh
formal/kao_ingress_props.sv
