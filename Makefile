# Pyay-L2 build: lint, elab, test, protocol, synth, pnr.
# Give a configuration on the make line (CLIENTS BANKS WAYS KIB MSHRS DATA_BITS) to
# run one build; with none, lint/elab/test run the default and the six corners.

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
JOBS ?= $(shell nproc)

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS ADDR_BITS SOURCE_BITS (doc/architecture.rst)
CONFIG_default := 8 4 16 2048 16 256 40 4
CONFIG_min     := 2 1 4 128 4 256 40 4
CONFIG_max     := 16 8 16 8192 32 256 40 4
CONFIG_pnr     := 4 1 8 256 8 128 40 4
CONFIG_odd     := 3 2 12 768 6 128 40 4
CONFIG_solo    := 1 8 4 128 32 256 40 4
CONFIG_crowd   := 16 1 16 128 8 128 40 4
CORNERS := min max pnr odd solo crowd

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
endif

# defines for a build name
defines = $(shell set -- $(CONFIG_$(1)); \
  echo PYL2_CLIENTS=$$1 PYL2_BANKS=$$2 PYL2_WAYS=$$3 PYL2_KIB=$$4 PYL2_MSHRS=$$5 PYL2_DATA_BITS=$$6 \
    PYL2_ADDR_BITS=$$7 PYL2_SOURCE_BITS=$$8)

RTL_F := $(ROOT)/rtl/pyl2.f
SVA_F := $(ROOT)/rtl/pyl2_sva.f
VLT := $(ROOT)/rtl/lint/verilator.vlt

.PHONY: all lint elab test protocol synth pnr clean
all: lint elab test

lint: $(addprefix lint-,$(BUILDS))
lint-%:
	@mkdir -p $(BUILD)/$*
	@echo "lint $*: $(CONFIG_$*)"
	verilator --lint-only -Wall --top-module pyl2_top $(VLT) $(addprefix +define+,$(call defines,$*)) \
	  -F $(RTL_F)
	slang --quiet --top pyl2_top $(addprefix -D,$(call defines,$*)) -F $(RTL_F) -F $(SVA_F)

elab: $(addprefix elab-,$(BUILDS))
elab-%:
	@mkdir -p $(BUILD)/$*
	@echo "elab $*: $(CONFIG_$*)"
	yosys -q -l $(BUILD)/$*/elab.log -p "read_slang --unroll-limit=1000000 $(addprefix -D,$(call defines,$*)) -F $(RTL_F) \
	  --top pyl2_top; hierarchy -check -top pyl2_top; proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"

test:
	python3 $(ROOT)/dv/run_tests.py --build-root $(BUILD) --jobs $(JOBS) \
	  $(foreach b,$(BUILDS),--build "$(b):$(CONFIG_$(b))")

protocol:
	$(MAKE) -C dv/protocol

clean:
	rm -rf $(BUILD)
