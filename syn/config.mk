# kaolin-bpd ASAP7 flow configuration

KAO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Design
# KAO_LANES selects the reduced-lane build and KAO_BLOCKS the number of code
# blocks. KAO_UNIT names a unit of kao_top to build on its own, and
# KAO_UNIT_BLOCK the code block of a unit that kao_top places once per block.
# Each build gets its own nickname, so that they share one work folder.
export KAO_LANES ?=
export KAO_BLOCKS ?=
export KAO_UNIT ?=
export KAO_UNIT_BLOCK ?=
export DESIGN_NAME = $(or $(KAO_UNIT),kao_top)
export DESIGN_NICKNAME = $(DESIGN_NAME)$(if $(KAO_LANES),_l$(KAO_LANES))$(if $(KAO_BLOCKS),_b$(KAO_BLOCKS))$(if $(KAO_UNIT_BLOCK),_blk$(KAO_UNIT_BLOCK))
export VERILOG_TOP_PARAMS = $(if $(KAO_UNIT_BLOCK),Block $(KAO_UNIT_BLOCK))
export PLATFORM = asap7

# Sources, include folders and defines from the synthesis list
KAO_SYN_LIST := $(shell cat $(KAO_ROOT)/rtl/kao_syn.f)
export VERILOG_FILES = $(addprefix $(KAO_ROOT)/,$(filter %.sv,$(KAO_SYN_LIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(KAO_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(KAO_SYN_LIST))))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(KAO_SYN_LIST))) \
  $(if $(KAO_LANES),-DKAO_LANES=$(KAO_LANES)) $(if $(KAO_BLOCKS),-DKAO_BLOCKS=$(KAO_BLOCKS))
export SDC_FILE = $(KAO_ROOT)/syn/constraint.sdc

# Memory macros named by the ASAP7 wrapper list
KAO_MACROS := $(filter fake%,$(notdir $(basename $(filter %.sv,$(shell cat $(KAO_ROOT)/rtl/asap7/kao_asap7.f)))))
export ADDITIONAL_LEFS = $(foreach macro,$(KAO_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KAO_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Synthesis
# The platform adder map is left out, so adders go through the Kogge-Stone
# map of the flow.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Map the full-size top with the area script of the flow
# Its single mapping pass replaces the five passes of the speed script, which
# do not finish on the flat million-cell top within the run time of make synth.
ifeq ($(KAO_LANES),)
export ABC_AREA = 1
endif

# Map the full-size top module by module
# A flat mapping of the million-cell top needs over 20 GB in ABC alone, which a
# 24 GB machine cannot give it. Kept modules are mapped once each, with a peak
# of 6.5 GB for Yosys.
ifeq ($(KAO_LANES),)
export SYNTH_HIERARCHICAL ?= 1
endif

# Corners, slow for synthesis and repair, both for the reports
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# A unit whose logic is small beside its macros gets a lower utilization, so
# that the core is taller than its 42 um macros with their halo. The reset
# synchronizer and the clock gate have a few cells and get a fixed core.
KAO_UTILIZATION_kao_ingress = 15
KAO_UTILIZATION_kao_dma = 25
KAO_UTILIZATION_kao_msg = 20
KAO_FIXED_CORE = kao_reset_sync kao_clk_gate
ifneq ($(filter $(KAO_UNIT),$(KAO_FIXED_CORE)),)
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
else
export CORE_UTILIZATION ?= $(or $(KAO_UTILIZATION_$(KAO_UNIT)),40)
endif
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Repair hold with a margin at the slow corner
# Repair sees only the slow corner, and macro write-data paths that it leaves
# just above zero there can end a fraction of a picosecond below zero at the fast
# corner after global routing. The margin covers that difference.
export HOLD_SLACK_MARGIN ?= 20
export PDN_TCL = $(KAO_ROOT)/syn/kao_pdn.tcl
export TAPCELL_TCL = $(KAO_ROOT)/syn/kao_tapcell.tcl
export POST_PDN_TCL = $(KAO_ROOT)/syn/kao_pdn_check.tcl
export POST_DETAIL_PLACE_TCL = $(KAO_ROOT)/syn/kao_place_check.tcl
export POST_GLOBAL_ROUTE_TCL = $(KAO_ROOT)/syn/kao_grt_report.tcl

# Place the external flops of a unit on its own tree
# The repair after clock tree synthesis moves into the hook, which runs it
# once the latency of clk_ext is measured.
ifneq ($(KAO_UNIT),)
export POST_CTS_TCL = $(KAO_ROOT)/syn/kao_cts_latency.tcl
export SKIP_CTS_REPAIR_TIMING = 1
endif
