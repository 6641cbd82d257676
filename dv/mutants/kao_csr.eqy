# kao_csr mutant equivalence
#
# Proved at 2 lanes (KAO_LANES=2), like the other proofs. Run from a mutant
# tree, which holds the unchanged RTL in gold/rtl and the mutant in rtl.
#
# Only a mutant inside kao_csr itself can be proved here. kao_csr_loader is
# kept as the same black box on both sides, because its image checker splits
# into a few thousand partitions and the proof would not finish in time. Its
# inputs are still compared as outputs of kao_csr.
#
# sim cannot step a black box, so the flops have no init values and both
# designs start from any state. The reset input stays free.

[gold]
read_slang -DSYNTHESIS -DKAO_LANES=2 gold/rtl/kao_pkg.sv gold/rtl/kao_csr_parser.sv gold/rtl/kao_csr_checker.sv gold/rtl/kao_csr_loader.sv gold/rtl/kao_csr.sv --top kao_csr --blackboxed-module kao_csr_loader
prep -top kao_csr
memory_map

[gate]
read_slang -DSYNTHESIS -DKAO_LANES=2 rtl/kao_pkg.sv rtl/kao_csr_parser.sv rtl/kao_csr_checker.sv rtl/kao_csr_loader.sv rtl/kao_csr.sv --top kao_csr --blackboxed-module kao_csr_loader
prep -top kao_csr
memory_map

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
