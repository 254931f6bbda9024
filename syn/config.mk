# OpenROAD-flow-scripts configuration for pyl2_top on ASAP7; the build (PYL2_* defines)
# comes from the Makefile's synth and pnr targets through PYL2_DEFINES.
export PLATFORM = asap7
# Top level: pyl2_top, or a unit's layout wrapper syn/<PYL2_TOP>.sv for unit-by-unit layout
PYL2_TOP ?= pyl2_top
export DESIGN_NAME = $(PYL2_TOP)
export DESIGN_NICKNAME = $(patsubst pyl2_top_%,pyl2_%,$(patsubst %_flat,%,$(PYL2_TOP))_$(PYL2_BUILD))

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Flop arrays kept out of the macros on purpose: the I/O adapter's line buffers (16 x 512,
# byte strobes) and line-wide queues that need more ports than a macro has; the RAM wrapper
# maps every array it holds over 4,096 bits to macros, so this bound only admits those flops
export SYNTH_MEMORY_MAX_BITS = 20480
# A layout wrapper, or the placeholder for a top level with flat ports
export VERILOG_FILES = $(or $(wildcard $(PYL2_ROOT)/syn/$(PYL2_TOP).sv),\
  $(PYL2_ROOT)/syn/pyl2_synth_files.sv)
export VERILOG_DEFINES = -D PYL2_ASAP7_MACROS $(foreach d,$(PYL2_DEFINES),-D $(d))
export SYNTH_SLANG_ARGS = --unroll-limit=1000000 -F $(PYL2_ROOT)/rtl/pyl2.f
export SDC_FILE = $(PYL2_ROOT)/syn/constraint.sdc

# Instances whose elaborated bodies match share one module (slang makes one per instance)
export SYNTH_CANONICALIZE_TCL = $(PYL2_ROOT)/syn/merge_modules.tcl
# Hierarchical synthesis (make synth): the banks' shared module is kept whole and mapped
# once, and each unit keeps its module so the stat report gives cells and area per unit;
# the rest is flattened into its parent; OpenROAD flattens the netlist on reading
ifeq ($(PYL2_HIER),1)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export PYL2_KEEP_MODULES = pyl2_bank pyl2_data pyl2_tagdir pyl2_pipe pyl2_mshr pyl2_evict \
  pyl2_fillq pyl2_pf pyl2_bank_dma pyl2_d_lanes pyl2_fabric pyl2_dma pyl2_mem pyl2_cmo pyl2_csr
endif

MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# Slow and fast corners, both timed
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
# Macros in mirrored pairs, both pin columns in one channel (syn/macro_grid.tcl): packed by
# the macro placer, they left their clock pins with no legal site near, CTS buffers moved up
# to 340 um and the macro clock skew reached 2 ns (hold -1.4 ns)
export MACRO_PLACEMENT_TCL = $(PYL2_ROOT)/syn/macro_grid.tcl
export PYL2_MACRO_CHANNEL = 10
# Macro-dominated units: the core follows the macro pairs instead of 2.5 times the macro area
# (utilization counts the macros; make pnr-floorplan: data 526 x 526 to 417 x 355 um, tagdir
# 141 x 141 to 230 x 61 um), as detailed-route memory follows the die area
# data: at 75 % with 10 um channels global route did not converge (horizontal overflow in the
# channel between the two macro rows, where M1 to M4 stop at the macros): 20 um channels and
# the core sized to the wider pairs (8 pairs of 60.7 um by 2 rows of 166.6 um)
ifeq ($(PYL2_TOP),pyl2_data_flat)
export CORE_UTILIZATION = 60
export CORE_ASPECT_RATIO = 0.72
export PYL2_MACRO_CHANNEL = 20
endif
ifeq ($(PYL2_TOP),pyl2_tagdir_flat)
export CORE_UTILIZATION = 57
export CORE_ASPECT_RATIO = 0.26
endif
# Port-dominated: the issue stage's 1,235 port bits need more edge than 40 % of its 338 um^2
# gives (the pin placer found 1,232 positions)
ifeq ($(PYL2_TOP),pyl2_dma_issue)
export CORE_UTILIZATION = 25
endif
# Likewise the pipe (5,934 port bits: 4,156 positions at 40 %) and the MSHR control part
# (4,427 port bits: 4,064 positions at 40 %)
ifeq ($(PYL2_TOP),pyl2_pipe_flat)
export CORE_UTILIZATION = 18
endif
ifeq ($(PYL2_TOP),pyl2_mshr_ctrl_flat)
export CORE_UTILIZATION = 32
endif
# The I/O adapter's two sides are each past 40,000 cells, mostly their 16 line buffers in
# flops (write 61,946 cells, read 52,183): laid out alone at 8 buffers (33,280 and 28,449)
ifneq ($(filter pyl2_dma_write pyl2_dma_read,$(PYL2_TOP)),)
export SYNTH_SLANG_ARGS += -G BUFFERS=8
endif
# The fill queue is past 40,000 cells at every legal size (pnr build 89,216 with 12 entries,
# mostly line payload in flops): laid out alone at 4 entries
ifeq ($(PYL2_TOP),pyl2_fillq)
export SYNTH_SLANG_ARGS += -G ENTRIES=4
# 4,088 port bits: 3,920 positions at 40 %
export CORE_UTILIZATION = 35
endif
export SKIP_LAST_GASP = 1
# Hold repair (CTS and global route) sees estimated parasitics; on the cmo unit detailed
# routing took up to 3.0 ps of BC hold slack from paths that global route put under 10 ps
# (phase_q to finish_o: +1.9 to -0.3). 5 ps covers that; 20 ps buffered nearly every short
# path (each sits about 2 ps above the 50 ps uncertainty) and hit the buffer limit in CTS
export HOLD_SLACK_MARGIN = 5
# csr: 5 ps left bank_err_i to err_q at -0.3 ps at BC after routing (input ports timed from one
# flop's clock, 7 ps earlier than that flop's)
ifeq ($(PYL2_TOP),pyl2_csr_flat)
export HOLD_SLACK_MARGIN = 10
endif
# evict: detailed routing takes a few ps of BC hold slack on the macros' pin channel (w_beat_q
# to raddr_in, the write-data and write-enable ports); 15 ps no longer converges in CTS with the
# ports' 40 ps minimum delay
ifeq ($(PYL2_TOP),pyl2_evict)
export HOLD_SLACK_MARGIN = 12
endif
# mshr_ctrl: 5 ps left dma_wr_data_i to the DMA write-miss beat flops at -0.6 ps at BC after
# routing
ifeq ($(PYL2_TOP),pyl2_mshr_ctrl_flat)
export HOLD_SLACK_MARGIN = 10
endif
# tagdir: 5 ps left the row-data ports into a macro at -1.3 ps at BC after routing
ifeq ($(PYL2_TOP),pyl2_tagdir_flat)
export HOLD_SLACK_MARGIN = 10
endif
