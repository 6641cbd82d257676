# Solution and conditioning store regions of kao_relay at 2 blocks. The lanes
# are cut to 2, because the store selects do not depend on the lane count.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DKAO_LANES=2 -DKAO_BLOCKS=2 kao_pkg.sv kao_secded_enc.sv kao_secded_dec.sv kao_ram_1rw.sv kao_adder_tree.sv kao_relay_table.sv kao_relay_corr.sv kao_relay_weight.sv kao_relay_pass.sv kao_relay_check.sv kao_relay.sv kao_relay_region_props.sv --top kao_relay_region_props
prep -top kao_relay_region_props

[files]
rtl/kao_pkg.sv
rtl/kao_secded_enc.sv
rtl/kao_secded_dec.sv
rtl/kao_ram_1rw.sv
rtl/kao_adder_tree.sv
rtl/kao_relay_table.sv
rtl/kao_relay_corr.sv
rtl/kao_relay_weight.sv
rtl/kao_relay_pass.sv
rtl/kao_relay_check.sv
rtl/kao_relay.sv
rtl/kao_assert.svh
formal/kao_relay_region_props.sv
