# kao_sched_corr mutant equivalence

# Every flop is matched, so the proof reduces to the combinational cone of the
# shared rounds. Run from a mutant tree, which holds the unchanged RTL in
# gold/rtl and the mutant in rtl.

[gold]
read_slang -DSYNTHESIS -Igold/rtl gold/rtl/kao_pkg.sv gold/rtl/kao_sched_corr.sv --top kao_sched_corr
prep -top kao_sched_corr

[gate]
read_slang -DSYNTHESIS -Irtl rtl/kao_pkg.sv rtl/kao_sched_corr.sv --top kao_sched_corr
prep -top kao_sched_corr

[strategy sat]
use sat
depth 1
