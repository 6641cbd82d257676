# Escalation write progress with AWREADY and WREADY high and responses
# within 4 cycles. Bounded check only, depth 60 covers two queued records.
# Run with ABC's bmc3, which finishes the 60 steps in less than half the
# time that smtbmc takes with bitwuzla or yices.

[options]
mode bmc
depth 60

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DKAO_PROGRESS kao_pkg.sv kao_ram_1rw.sv kao_secded_enc.sv kao_secded_dec.sv kao_dma_queue.sv kao_dma.sv kao_dma_props.sv --top kao_dma_props
prep -top kao_dma_props

[files]
rtl/kao_pkg.sv
rtl/kao_ram_1rw.sv
rtl/kao_secded_enc.sv
rtl/kao_secded_dec.sv
rtl/kao_dma_queue.sv
rtl/kao_dma.sv
rtl/kao_assert.svh
formal/kao_dma_props.sv
