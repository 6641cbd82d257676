# kao_window_patch mutant equivalence
#
# Proved at 2 lanes (KAO_LANES=2). Run from a mutant tree, which holds the
# unchanged RTL in gold/rtl and the mutant in rtl.
#
# Both designs start from their reset values, which sim writes back as init
# values. The operand select flags, the selected word and the y shifter are
# left unmatched, because the selected word differs between the two designs
# after reset until the first walk. The partition that loads the y shift
# register then carries the reset state of the select stage.
# select_full_q is only read while select_valid_q is set, and every cycle that
# sets select_valid_q also reloads select_full_q.

[gold]
read_slang -DSYNTHESIS -DKAO_LANES=2 gold/rtl/kao_pkg.sv gold/rtl/kao_shift.sv gold/rtl/kao_window_patch.sv --top kao_window_patch
prep -top kao_window_patch
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[gate]
read_slang -DSYNTHESIS -DKAO_LANES=2 rtl/kao_pkg.sv rtl/kao_shift.sv rtl/kao_window_patch.sv --top kao_window_patch
prep -top kao_window_patch
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[match *]
gold-nomatch select_full_q
gold-nomatch select_valid_q
gold-nomatch select_data
gold-nomatch shift_y_data
gold-nomatch u_shift_y.*
gate-nomatch select_full_q
gate-nomatch select_valid_q
gate-nomatch select_data
gate-nomatch shift_y_data
gate-nomatch u_shift_y.*

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
