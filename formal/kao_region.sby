# Engine store regions of every context, two blocks and two lanes
# Proved by k-induction, depth 20 covers the 16-cycle issue to write-back span.

[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DKAO_BLOCKS=2 kao_pkg.sv kao_post_pkg.sv kao_ram_1r1w.sv kao_parity.sv kao_shift.sv kao_post_fifo.sv kao_post_fwd.sv kao_post_back.sv kao_post.sv kao_cnu.sv kao_msg.sv kao_region_props.sv --top kao_region_props
prep -top kao_region_props

[files]
build/formal/small/kao_pkg.sv
rtl/kao_post_pkg.sv
rtl/kao_ram_1r1w.sv
rtl/kao_parity.sv
rtl/kao_shift.sv
rtl/kao_post_fifo.sv
rtl/kao_post_fwd.sv
rtl/kao_post_back.sv
rtl/kao_post.sv
rtl/kao_cnu.sv
rtl/kao_msg.sv
rtl/kao_assert.svh
formal/kao_region_props.sv
