# Conditioning store ownership and one delivery per window in the correlated
# exchange, with kao_sched_corr and kao_relay_corr joined and the context
# steps of kao_sched modelled in the harness. The lanes are cut to 2, because
# the exchange control does not depend on the lane count.

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DKAO_LANES=2 kao_pkg.sv kao_secded_enc.sv kao_secded_dec.sv kao_ram_1rw.sv kao_sched_corr.sv kao_relay_corr.sv kao_corr_props.sv --top kao_corr_props
prep -top kao_corr_props

[files]
rtl/kao_pkg.sv
rtl/kao_secded_enc.sv
rtl/kao_secded_dec.sv
rtl/kao_ram_1rw.sv
rtl/kao_sched_corr.sv
rtl/kao_relay_corr.sv
rtl/kao_assert.svh
formal/kao_corr_props.sv
