# Pyay-L2 build: lint, elab, test, coverage, mutants, protocol, synth, pnr.
# Give a configuration on the make line (CLIENTS BANKS WAYS KIB MSHRS DATA_BITS) to
# run one build; with none, lint/elab/test run the default and the six corners.

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
JOBS ?= $(shell nproc)

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS ADDR_BITS SOURCE_BITS (interface specification, section 1)
CONFIG_default := 8 4 16 2048 16 256 40 4
CONFIG_min     := 2 1 4 128 4 256 40 4
CONFIG_max     := 16 8 16 8192 32 256 40 4
CONFIG_pnr     := 4 1 8 256 8 128 40 4
CONFIG_odd     := 3 2 12 768 6 128 40 4
CONFIG_solo    := 1 8 4 128 32 256 40 4
CONFIG_crowd   := 16 1 16 128 8 128 40 4
CORNERS := min max pnr odd solo crowd
# the smallest and largest sets per bank and the ADDR_BITS and SOURCE_BITS limits, which no
# corner reaches: linted, and in test and coverage a short subset (the testlist rows naming them)
CONFIG_sets16  := 2 8 16 128 16 256 56 6
CONFIG_sets32k := 8 1 4 8192 16 256 32 1
SIZE_BUILDS := sets16 sets32k

CONFIG_KEYS := CLIENTS BANKS WAYS KIB MSHRS DATA_BITS ADDR_BITS SOURCE_BITS
GIVEN := $(strip $(foreach k,$(CONFIG_KEYS),$(if $(filter command line,$(origin $(k))),$(k))))

ifneq ($(GIVEN),)
  # One build from the make line; unset keys take the default build's values
  default_value = $(word $(1),$(CONFIG_default))
  CLIENTS   ?= $(call default_value,1)
  BANKS     ?= $(call default_value,2)
  WAYS      ?= $(call default_value,3)
  KIB       ?= $(call default_value,4)
  MSHRS     ?= $(call default_value,5)
  DATA_BITS ?= $(call default_value,6)
  ADDR_BITS ?= $(call default_value,7)
  SOURCE_BITS ?= $(call default_value,8)
  CONFIG_custom := $(CLIENTS) $(BANKS) $(WAYS) $(KIB) $(MSHRS) $(DATA_BITS) $(ADDR_BITS) $(SOURCE_BITS)
  BUILDS := custom
else
  BUILDS ?= default $(CORNERS)
  LINT_ONLY := $(SIZE_BUILDS)
  # test and coverage run the size builds too, unless BUILDS is given
  TEST_SIZES := $(if $(filter command line,$(origin BUILDS)),,$(SIZE_BUILDS))
endif

# defines for a build name
defines = $(shell set -- $(CONFIG_$(1)); \
  echo PYL2_CLIENTS=$$1 PYL2_BANKS=$$2 PYL2_WAYS=$$3 PYL2_KIB=$$4 PYL2_MSHRS=$$5 PYL2_DATA_BITS=$$6 \
    PYL2_ADDR_BITS=$$7 PYL2_SOURCE_BITS=$$8)

RTL_F := $(ROOT)/rtl/pyl2.f
SVA_F := $(ROOT)/rtl/pyl2_sva.f
VLT := $(ROOT)/rtl/lint/verilator.vlt

.PHONY: all lint lint-illegal elab test units coverage mutants protocol formal formal-deep synth pnr clean
all: lint elab test

lint: $(addprefix lint-,$(BUILDS) $(LINT_ONLY)) lint-illegal
lint-%:
	@mkdir -p $(BUILD)/$*
	@echo "lint $*: $(CONFIG_$*)"
	verilator --lint-only -Wall --top-module pyl2_top $(VLT) $(addprefix +define+,$(call defines,$*)) \
	  -F $(RTL_F)
	slang --quiet --top pyl2_top $(addprefix -D,$(call defines,$*)) -F $(RTL_F) -F $(SVA_F)

# Each illegal combination of dv/illegal/builds.txt must stop slang's elaboration with its own
# $fatal message and no other
lint-illegal:
	python3 $(ROOT)/dv/illegal/check_illegal.py --list $(ROOT)/dv/illegal/builds.txt --rtl $(RTL_F)

# elab: read_slang elaborates the design flat. No optimization anywhere (--no-proc, then proc
# -noopt; no opt_clean): folding constants or removing unused logic could only hide a loop or an
# undriven bit. check's loop search costs about the square of a cell's port width, so wide
# $demux cells go to comparisons (demuxmap) and wide bitwise cells to 64-bit slices (elab_split.v);
# both keep every bit-to-bit path and driver. yosys -d puts each pass's time at the end of elab.log.
ELAB_SPLIT := $(ROOT)/rtl/lint/elab_split.v
ELAB_WIDE := t:\$$mux t:\$$bwmux %u t:\$$buf %u r:WIDTH>64 %i \
  t:\$$not t:\$$and %u t:\$$or %u t:\$$xor %u t:\$$xnor %u r:Y_WIDTH>64 %i
elab: $(addprefix elab-,$(BUILDS))
elab-%:
	@mkdir -p $(BUILD)/$*
	@echo "elab $*: $(CONFIG_$*)"
	yosys -d -q -l $(BUILD)/$*/elab.log -p "read_slang --unroll-limit=1000000 --no-proc $(addprefix -D,$(call defines,$*)) \
	  -F $(RTL_F) --top pyl2_top; hierarchy -check -top pyl2_top; proc -noopt; flatten; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; demuxmap; \
	  techmap -max_iter 1 -map $(ELAB_SPLIT) $(ELAB_WIDE); check -assert"

# UNIT_FOLDERS: the dv/unit folders that test and coverage run beside the builds ('all' or 'none';
# .ci/run runs them as their own stage, make units)
UNIT_FOLDERS ?= all
test:
	python3 $(ROOT)/dv/run_tests.py --build-root $(BUILD) --jobs $(JOBS) --units $(UNIT_FOLDERS) \
	  $(foreach b,$(BUILDS) $(TEST_SIZES),--build "$(b):$(CONFIG_$(b))")

# the unit folders alone, as make test runs them
units:
	python3 $(ROOT)/dv/run_tests.py --build-root $(BUILD)/units --jobs $(JOBS) --units all

# make test on coverage builds (one verilation per build, the same runs give the verdicts and the
# coverage data), then the merge of all builds: lines, branches, cover points, and control-state
# toggles of the TOGGLE_BUILDS (Coverage and mutants). Fails on a failed test, below target, or on
# missing data.
TOGGLE_BUILDS ?= min
coverage:
	rm -rf $(addsuffix /tb/logs,$(addprefix $(BUILD)/coverage/,$(BUILDS) $(TEST_SIZES)))
	rc=0; python3 $(ROOT)/dv/run_tests.py --build-root $(BUILD)/coverage --jobs $(JOBS) --coverage --units $(UNIT_FOLDERS) \
	  --toggle-builds "$(TOGGLE_BUILDS)" $(foreach b,$(BUILDS) $(TEST_SIZES),--build "$(b):$(CONFIG_$(b))") || rc=1; \
	python3 $(ROOT)/dv/coverage/report.py --data $(BUILD)/coverage --builds "$(strip $(BUILDS) $(TEST_SIZES))" || rc=1; \
	exit $$rc

# The 30 faults of dv/mutants/mutants.tsv, each on a copy of the tree against its named test or
# proof; MUTANT_UNITS are the units whose share runs.
# MUTANT_BASELINE=tree runs the unit benches' baseline from the binaries of make units in this tree
# (.ci/run, after make units; not beside it, as both would build the same folders)
MUTANT_UNITS ?= arrays cmo common csr fabric mem mshr pf pipe
MUTANT_JOBS ?= 4
MUTANT_BASELINE ?= copy
mutants:
	python3 $(ROOT)/dv/mutants/run_mutants.py --work $(BUILD)/mutants --baseline --units "$(MUTANT_UNITS)" \
	  --baseline-units $(MUTANT_BASELINE) --parallel $(MUTANT_JOBS)

protocol:
	$(MAKE) -C dv/protocol

protocol-full:
	$(MAKE) -C dv/protocol full

formal:
	$(MAKE) -C dv/formal BUILD=$(BUILD)/formal

# long proofs and deep bounded checks, not in CI (Formal checks)
formal-deep:
	$(MAKE) -C dv/formal deep BUILD=$(BUILD)/formal

clean:
	rm -rf $(BUILD)

# Synthesis and layout on OpenROAD-flow-scripts, ASAP7 (Synthesis and layout).
# synth: the default build, synthesized with the banks' shared module mapped once, and timed
# flat at both corners. pnr: the pnr build is synthesized whole; past 40,000 cells it is laid
# out unit by unit (PNR_UNIT; a unit with interface ports through its layout wrapper
# syn/pyl2_<unit>_flat.sv), from the same config.mk and SDC.
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= 4
PNR_BUILD ?= pnr
PNR_UNIT ?= data
# A unit with interface ports is laid out through its wrapper syn/pyl2_<unit>_flat.sv
PNR_WRAPPER = $(wildcard $(ROOT)/syn/pyl2_$(PNR_UNIT)_flat.sv)
PNR_TOP = $(if $(filter top,$(PNR_UNIT)),pyl2_top,$(if $(PNR_WRAPPER),pyl2_$(PNR_UNIT)_flat,pyl2_$(PNR_UNIT)))
PNR_NAME = $(if $(filter top,$(PNR_UNIT)),pyl2_$(PNR_BUILD),pyl2_$(PNR_UNIT)_$(PNR_BUILD))
# ORFS make: $(1) flow folder (synth or pnr), $(2) build, $(3) top module
orfs = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(BUILD)/$(1) \
  PYL2_ROOT=$(ROOT) PYL2_BUILD=$(2) PYL2_TOP=$(3) PYL2_DEFINES="$(call defines,$(2))" \
  PYL2_HIER=$(if $(filter synth,$(1)),1,0) NUM_CORES=$(NUM_CORES)
# ORFS folders: $(1) flow folder, $(2) kind (results, reports, logs), $(3) design nickname
orfs_dir = $(BUILD)/$(1)/$(2)/asap7/$(3)/base
# ORFS tracks only VERILOG_FILES, not the RTL read through -F: drop a netlist older than
# any source ($(1) flow folder, $(2) build, $(3) top, $(4) nickname)
SYN_SOURCES = $(shell find $(ROOT)/rtl $(ROOT)/syn -name '*.sv' -o -name '*.f' -o -name '*.mk' \
  -o -name '*.sdc')
orfs_fresh = if [ -n "$$(find $(SYN_SOURCES) -newer $(call orfs_dir,$(1),results,$(4))/1_2_yosys.v \
  2>/dev/null | head -1)" ]; then $(call orfs,$(1),$(2),$(3)) clean_synth; fi

.PHONY: synth-netlist synth-sta pnr-synth pnr-synth-sta pnr-unit-synth pnr-floorplan pnr-layout pnr-check pnr-gatesim
synth: synth-sta

synth-netlist:
	$(call orfs_fresh,synth,default,pyl2_top,pyl2_default)
	$(call orfs,synth,default,pyl2_top) synth

# OpenSTA on a netlist at WC and BC ($(1) flow folder, $(2) build); the summary fails on a
# missing or unparsable report
define netlist_sta
	@mkdir -p $(BUILD)/$(1)/netlist_$(2)
	$(call orfs,$(1),$(2),pyl2_top) run RUN_SCRIPT=$(ROOT)/syn/sta_corners.tcl \
	  RUN_LOG_NAME_STEM=pyl2_sta PYL2_STA_DIR=$(BUILD)/$(1)/netlist_$(2) PYL2_STA_STAGE=netlist \
	  > $(BUILD)/$(1)/netlist_$(2)/sta.log 2>&1
	grep '^module .pyl2_' $(call orfs_dir,$(1),results,pyl2_$(2))/1_1_yosys_canonicalize.rtlil \
	  > $(BUILD)/$(1)/netlist_$(2)/modules.txt
	python3 $(ROOT)/syn/timing_summary.py --dir $(BUILD)/$(1)/netlist_$(2) --stage netlist \
	  --rtl $(ROOT)/rtl --stat $(call orfs_dir,$(1),reports,pyl2_$(2))/synth_stat.txt \
	  --modules $(BUILD)/$(1)/netlist_$(2)/modules.txt
endef

synth-sta: synth-netlist
	$(call netlist_sta,synth,default)

pnr: pnr-synth pnr-check

# The whole pnr build: its cell count sets the layout size, and the gate-level test runs on it
pnr-synth:
	$(call orfs_fresh,pnr,$(PNR_BUILD),pyl2_top,pyl2_$(PNR_BUILD))
	$(call orfs,pnr,$(PNR_BUILD),pyl2_top) synth

pnr-synth-sta: pnr-synth
	$(call netlist_sta,pnr,$(PNR_BUILD))

# One unit's synthesis alone (the first step of pnr-layout), for its cell count
pnr-unit-synth:
	$(call orfs_fresh,pnr,$(PNR_BUILD),$(PNR_TOP),$(PNR_NAME))
	$(call orfs,pnr,$(PNR_BUILD),$(PNR_TOP)) synth

# One unit's floorplan alone (die, macro placement, tapcells, power grid), redone each time so
# that it follows the config and macro_grid.tcl; prints die, core and the macro arrangement
pnr-floorplan:
	$(call orfs_fresh,pnr,$(PNR_BUILD),$(PNR_TOP),$(PNR_NAME))
	$(call orfs,pnr,$(PNR_BUILD),$(PNR_TOP)) clean_floorplan
	$(call orfs,pnr,$(PNR_BUILD),$(PNR_TOP)) floorplan
	grep -h -e 'IFP-010[0-4]' -e '^macro_grid:' $(call orfs_dir,pnr,logs,$(PNR_NAME))/2_1_floorplan.log \
	  $(call orfs_dir,pnr,logs,$(PNR_NAME))/2_2_floorplan_macro.log

# Floorplan with macro placement, place, CTS, global and detailed route, fill, final report
pnr-layout:
	$(call orfs_fresh,pnr,$(PNR_BUILD),$(PNR_TOP),$(PNR_NAME))
	$(call orfs,pnr,$(PNR_BUILD),$(PNR_TOP)) finish

# Routing and timing checks on the final layout at WC and BC
pnr-check: pnr-layout
	@mkdir -p $(BUILD)/pnr/$(PNR_NAME)
	$(call orfs,pnr,$(PNR_BUILD),$(PNR_TOP)) run RUN_SCRIPT=$(ROOT)/syn/sta_corners.tcl \
	  RUN_LOG_NAME_STEM=pyl2_sta PYL2_STA_DIR=$(BUILD)/pnr/$(PNR_NAME) PYL2_STA_STAGE=route \
	  > $(BUILD)/pnr/$(PNR_NAME)/sta.log 2>&1
	grep '^module .pyl2_' $(call orfs_dir,pnr,results,$(PNR_NAME))/1_1_yosys_canonicalize.rtlil \
	  > $(BUILD)/pnr/$(PNR_NAME)/modules.txt
	python3 $(ROOT)/syn/timing_summary.py --dir $(BUILD)/pnr/$(PNR_NAME) --stage route \
	  --rtl $(ROOT)/rtl --stat $(call orfs_dir,pnr,reports,$(PNR_NAME))/synth_stat.txt \
	  --modules $(BUILD)/pnr/$(PNR_NAME)/modules.txt \
	  --route-log $(call orfs_dir,pnr,logs,$(PNR_NAME))/5_2_route.log --signoff

# Icarus on the pnr build's synthesized pyl2_top: reset from X, then one AcquireS miss
GATESIM_DIR = $(BUILD)/pnr/gatesim_$(PNR_BUILD)
GATESIM_NETLIST = $(call orfs_dir,pnr,results,pyl2_$(PNR_BUILD))/1_2_yosys.v
STDCELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
pnr-gatesim: pnr-synth
	@mkdir -p $(GATESIM_DIR)
	python3 $(ROOT)/syn/gatesim_ports.py $(GATESIM_NETLIST) $(GATESIM_DIR)/gatesim_ports.vh
	iverilog -g2012 -o $(GATESIM_DIR)/gatesim.vvp -s gatesim_tb -I $(GATESIM_DIR) \
	  $(ROOT)/syn/gatesim_tb.v $(ROOT)/syn/fakeram_models.v $(GATESIM_NETLIST) \
	  $(wildcard $(STDCELL_MODELS)/*RVT*.v) $(STDCELL_MODELS)/empty.v \
	  > $(GATESIM_DIR)/compile.log 2>&1 || { tail -20 $(GATESIM_DIR)/compile.log; exit 1; }
	cd $(GATESIM_DIR) && vvp -n gatesim.vvp | tee sim.log
	grep -q '^GATESIM PASS' $(GATESIM_DIR)/sim.log
