# kao_dma mutant equivalence
#
# Proved at 2 lanes (KAO_LANES=2). The read path does not depend on the lane
# count. Run from a mutant tree, which holds the unchanged RTL in gold/rtl and
# the mutant in rtl.
#
# kao_dma_env wraps both designs in the same environment, which drops read
# beats until the first read burst is issued after reset, as an AXI4
# subordinate must. It also presents the read address valid one cycle late.
#
# Both designs start from their reset values, which sim writes back as init
# values, and the reset input stays free afterwards. The read control flops and
# the nets between them are left unmatched, so the reset state of abort_q is
# carried into the partitions that read it.

[gold]
read_slang -DSYNTHESIS -DKAO_LANES=2 gold/rtl/kao_pkg.sv gold/rtl/kao_ram_1rw.sv gold/rtl/kao_secded_enc.sv gold/rtl/kao_secded_dec.sv gold/rtl/kao_dma_queue.sv gold/rtl/kao_dma.sv dv/mutants/kao_dma_env.sv --top kao_dma_env
prep -flatten -top kao_dma_env
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[gate]
read_slang -DSYNTHESIS -DKAO_LANES=2 rtl/kao_pkg.sv rtl/kao_ram_1rw.sv rtl/kao_secded_enc.sv rtl/kao_secded_dec.sv rtl/kao_dma_queue.sv rtl/kao_dma.sv dv/mutants/kao_dma_env.sv --top kao_dma_env
prep -flatten -top kao_dma_env
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[match *]
gold-nomatch issued_q
gold-nomatch m_axi_arvalid_o
gold-nomatch u_dma.abort_q
gold-nomatch u_dma.read_left_q
gold-nomatch u_dma.arvalid_q
gold-nomatch u_dma.reads_q
gold-nomatch u_dma.plan_ready_q
gold-nomatch u_dma.read_beat
gold-nomatch u_dma.read_done
gold-nomatch u_dma.launch_read
gold-nomatch u_dma.m_axi_rvalid_i
gold-nomatch u_dma.m_axi_arvalid_o
gate-nomatch issued_q
gate-nomatch m_axi_arvalid_o
gate-nomatch u_dma.abort_q
gate-nomatch u_dma.read_left_q
gate-nomatch u_dma.arvalid_q
gate-nomatch u_dma.reads_q
gate-nomatch u_dma.plan_ready_q
gate-nomatch u_dma.read_beat
gate-nomatch u_dma.read_done
gate-nomatch u_dma.launch_read
gate-nomatch u_dma.m_axi_rvalid_i
gate-nomatch u_dma.m_axi_arvalid_o

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
