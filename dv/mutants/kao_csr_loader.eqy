# kao_csr_loader mutant equivalence
#
# Proved at 2 lanes (KAO_LANES=2). Run from a mutant tree, which holds the
# unchanged RTL in gold/rtl and the mutant in rtl.
#
# kao_csr_loader_env joins the loader to kao_sched_steer, the only consumer of
# table_update_o, as kao_top does through kao_csr and kao_sched. A change that
# shows on table_update_o but not on the steering outputs is then equivalent.
# The parser and the image checker are turned into the same black boxes on
# both sides after sim has run, so only a mutant in the loader itself can be
# proved here. The hierarchy is kept until then, because sim cannot step a
# black box.
#
# Both designs start from their reset values, which sim writes back as init
# values, and the reset input stays free afterwards. The update pulse and the
# walk count and settled flag of the steering are left unmatched, so their
# reset state is carried into the partition that drives settled_o. The walk
# position and its fields are proved on their own and then amended into the
# partitions that read them, because the count moves only at the last walk
# step and a free walk position would reach it in the first cycle.
#
# The wide table, geometry and steering buses are joined into one partition
# per bus. Bit by bit they give over 4,000 partitions.

[gold]
read_slang -DSYNTHESIS -DKAO_LANES=2 gold/rtl/kao_pkg.sv gold/rtl/kao_csr_parser.sv gold/rtl/kao_csr_checker.sv gold/rtl/kao_csr_loader.sv gold/rtl/kao_sched_steer.sv dv/mutants/kao_csr_loader_env.sv --top kao_csr_loader_env --keep-hierarchy
hierarchy -top kao_csr_loader_env
proc
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
blackbox kao_csr_parser* kao_csr_checker*
prep -flatten -top kao_csr_loader_env
memory_map

[gate]
read_slang -DSYNTHESIS -DKAO_LANES=2 rtl/kao_pkg.sv rtl/kao_csr_parser.sv rtl/kao_csr_checker.sv rtl/kao_csr_loader.sv rtl/kao_sched_steer.sv dv/mutants/kao_csr_loader_env.sv --top kao_csr_loader_env --keep-hierarchy
hierarchy -top kao_csr_loader_env
proc
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
blackbox kao_csr_parser* kao_csr_checker*
prep -flatten -top kao_csr_loader_env
memory_map

[match kao_csr_loader_env]
gold-nomatch table_update
gold-nomatch u_loader.update_q
gold-nomatch u_loader.table_update_o
gold-nomatch u_steer.update_i
gold-nomatch u_steer.walks_q
gold-nomatch u_steer.settled_q
gate-nomatch table_update
gate-nomatch u_loader.update_q
gate-nomatch u_loader.table_update_o
gate-nomatch u_steer.update_i
gate-nomatch u_steer.walks_q
gate-nomatch u_steer.settled_q

[collect kao_csr_loader_env]
join table_o
join u_steer.table_i
join geom_o
join u_steer.geom_i
join u_steer.layer_cols_o
join u_steer.unit_cols_o
join u_steer.unit_slots_o
join inject_col_o
join u_steer.inject_col_o

[partition kao_csr_loader_env]
amend u_steer.walk_q
amend u_steer.walk_basis
amend u_steer.walk_row
amend u_steer.walk_beat

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
