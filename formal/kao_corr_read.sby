# Phase-2 reads of a conditioning store against the copy writes of the next
# window, on the harness of kao_corr.sby. The depth reaches a phase-2 window
# cut at its first boundary with the partner's next copy waiting.

[options]
mode prove
depth 32

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DKAO_CORR_READS -DKAO_LANES=2 kao_pkg.sv kao_secded_enc.sv kao_secded_dec.sv kao_ram_1rw.sv kao_sched_corr.sv kao_relay_corr.sv kao_corr_props.sv --top kao_corr_props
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
