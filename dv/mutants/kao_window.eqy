# kao_window mutant equivalence
#
# Proved at 2 lanes (KAO_LANES=2). Run from a mutant tree, which holds the
# unchanged RTL in gold/rtl and the mutant in rtl. Every flop is matched, so
# the proof reduces to the combinational cone of the changed line.

[gold]
read_slang -DSYNTHESIS -DKAO_LANES=2 -Igold/rtl gold/rtl/kao_pkg.sv gold/rtl/kao_shift.sv gold/rtl/kao_window_patch.sv gold/rtl/kao_window_store.sv gold/rtl/kao_window.sv --top kao_window
prep -top kao_window
memory_map

[gate]
read_slang -DSYNTHESIS -DKAO_LANES=2 -Irtl rtl/kao_pkg.sv rtl/kao_shift.sv rtl/kao_window_patch.sv rtl/kao_window_store.sv rtl/kao_window.sv --top kao_window
prep -top kao_window
memory_map

[strategy sat]
use sat
depth 1
