# kao_cnu mutant equivalence
#
# Proved at 2 lanes (KAO_LANES=2), because every lane repeats the same logic
# under its own mask bit. Run from a mutant tree, which holds the unchanged
# RTL in gold/rtl and the mutant in rtl.
#
# Both designs start from their reset values, which sim writes back as init
# values, and the reset input stays free afterwards. The stage 7 flops and
# the edge flags are left unmatched, so the reset state of stage 7 is carried
# through the sequential partitions that read it. Property-directed
# reachability closes those partitions, where k-induction stays unknown on
# states in which the two copies of edge_valid_q differ.

[gold]
read_slang -DSYNTHESIS -DKAO_LANES=2 gold/rtl/kao_pkg.sv gold/rtl/kao_cnu.sv --top kao_cnu
prep -top kao_cnu
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[gate]
read_slang -DSYNTHESIS -DKAO_LANES=2 rtl/kao_pkg.sv rtl/kao_cnu.sv --top kao_cnu
prep -top kao_cnu
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[match *]
gold-nomatch acc_*
gold-nomatch edge_valid_*
gate-nomatch acc_*
gate-nomatch edge_valid_*

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
