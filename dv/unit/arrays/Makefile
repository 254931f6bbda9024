# Arrays unit test: builds the testbench for a few configurations with
# Verilator (assertions on) and prints the summed 'N passed, N failed' line.

ROOT := $(abspath ../../..)
# loops of more than 4 iterations stay loops in the C++, as in the top-level builds (known issues, ci-time)
UNROLL ?= 4
BUILD ?= $(ROOT)/build/arrays
RTL ?= $(ROOT)/rtl
SEED ?= 1
# C++ at -O0: the runs are short, so compiling is most of the folder's CPU time (-O0 about half of -Os)
# OPT_SLOW empty (g++ default -O0): a key apart from OPT_FAST's, so ccache keeps both precompiled headers
OPT ?= OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS [extra define]
CONFIG_default := 8 4 16 2048 16 256
CONFIG_odd     := 3 2 12 768 6 128
CONFIG_min     := 2 1 4 128 4 256
CONFIG_macros  := 4 1 8 256 8 128 PYL2_ASAP7_MACROS
CONFIGS ?= default odd min macros

SOURCES := $(RTL)/pkg/pyl2_pkg.sv $(RTL)/if/pyl2_tagdir_if.sv $(RTL)/if/pyl2_data_if.sv \
  $(RTL)/common/pyl2_sram_1p.sv $(RTL)/common/pyl2_sram_1r1w.sv -F $(RTL)/arrays/arrays.f \
  -F $(RTL)/arrays/arrays_sva.f \
  pyl2_plru_check.sv pyl2_arrays_tb.sv
MACRO_MODELS := $(wildcard fakeram/*.sv)
TB_DEPS := $(wildcard $(RTL)/arrays/*.sv $(RTL)/common/*.sv $(RTL)/pkg/*.sv $(RTL)/if/*.sv *.sv) \
  $(MACRO_MODELS)

defines = $(shell set -- $(CONFIG_$(1)); \
  echo +define+PYL2_CLIENTS=$$1+PYL2_BANKS=$$2+PYL2_WAYS=$$3+PYL2_KIB=$$4+PYL2_MSHRS=$$5+PYL2_DATA_BITS=$$6$${7:+ +define+$$7})

.PHONY: all clean
all: $(foreach c,$(CONFIGS),$(BUILD)/$(c)/Vpyl2_arrays_tb)
	@pass=0; fail=0; \
	for c in $(CONFIGS); do \
	  echo "== arrays $$c"; \
	  $(BUILD)/$$c/Vpyl2_arrays_tb +verilator+seed+$(SEED) > $(BUILD)/$$c/run.log 2>&1; \
	  cat $(BUILD)/$$c/run.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$$c/run.log | tail -1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); echo "FAIL arrays $$c: no result line"; \
	  else pass=$$((pass + $$(echo $$line | cut -d' ' -f1))); \
	       fail=$$((fail + $$(echo $$line | cut -d' ' -f3))); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

$(BUILD)/%/Vpyl2_arrays_tb: $(TB_DEPS)
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert --unroll-count $(UNROLL) -j 2 -MAKEFLAGS "$(OPT)" -Wno-fatal -Wno-lint -Wno-style \
	  --top-module pyl2_arrays_tb --Mdir $(BUILD)/$* $(call defines,$*) \
	  $(if $(findstring PYL2_ASAP7_MACROS,$(CONFIG_$*)),$(MACRO_MODELS)) $(SOURCES) \
	  > $(BUILD)/$*/build.log 2>&1 || { cat $(BUILD)/$*/build.log; exit 1; }

clean:
	rm -rf $(BUILD)

# Standalone lint of the unit for the seven fixed builds, behavioral and macro-tiled
LINT_BUILDS := "8 4 16 2048 16 256" "2 1 4 128 4 256" "16 8 16 8192 32 256" "4 1 8 256 8 128" \
  "3 2 12 768 6 128" "1 8 4 128 32 256" "16 1 16 128 8 128"
LINT_FILES := $(RTL)/pkg/pyl2_pkg.sv $(RTL)/if/pyl2_tagdir_if.sv $(RTL)/if/pyl2_data_if.sv \
  $(RTL)/common/pyl2_sram_1p.sv $(RTL)/common/pyl2_sram_1r1w.sv -F $(RTL)/arrays/arrays.f \
  $(abspath pyl2_arrays_lint_top.sv)
.PHONY: lint
lint:
	@set -e; for b in $(LINT_BUILDS); do set -- $$b; echo "lint arrays: $$b"; \
	  vdef="+define+PYL2_CLIENTS=$$1+PYL2_BANKS=$$2+PYL2_WAYS=$$3+PYL2_KIB=$$4+PYL2_MSHRS=$$5+PYL2_DATA_BITS=$$6"; \
	  sdef="-DPYL2_CLIENTS=$$1 -DPYL2_BANKS=$$2 -DPYL2_WAYS=$$3 -DPYL2_KIB=$$4 -DPYL2_MSHRS=$$5 -DPYL2_DATA_BITS=$$6"; \
	  verilator --lint-only -Wall $(RTL)/lint/verilator.vlt $$vdef $(LINT_FILES) \
	    -F $(RTL)/arrays/arrays_sva.f --top-module pyl2_arrays_lint_top; \
	  verilator --lint-only -Wall $(RTL)/lint/verilator.vlt $$vdef +define+PYL2_ASAP7_MACROS \
	    $(abspath $(MACRO_MODELS)) $(LINT_FILES) --top-module pyl2_arrays_lint_top; \
	  slang -q $$sdef $(LINT_FILES) -F $(RTL)/arrays/arrays_sva.f --top pyl2_arrays_lint_top; \
	  slang -q $$sdef -DPYL2_ASAP7_MACROS $(abspath $(MACRO_MODELS)) $(LINT_FILES) \
	    --top pyl2_arrays_lint_top; \
	done
