# Unit test of the I/O adapter (pyl2_dma) on Verilator: builds and runs each configuration,
# then prints the summed 'N passed, N failed'. 'make lint' lints the unit alone.

ROOT := $(abspath ../../..)
# loops of more than 4 iterations stay loops in the C++, as in the top-level builds (known issues, ci-time)
UNROLL ?= 4
BUILD := $(ROOT)/build/dma/unit
SEED ?= 1

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS (architecture: test configurations)
CONFIG_default := 8 4 16 2048 16 256
CONFIG_min     := 2 1 4 128 4 256
CONFIG_pnr     := 4 1 8 256 8 128
CONFIG_odd     := 3 2 12 768 6 128
CONFIG_solo    := 1 8 4 128 32 256
CONFIG_crowd   := 16 1 16 128 8 128
CONFIG_max     := 16 8 16 8192 32 256
CONFIGS ?= default min pnr odd solo crowd max

defines = $(shell set -- $(CONFIG_$(1)); echo +define+PYL2_CLIENTS=$$1 +define+PYL2_BANKS=$$2 \
  +define+PYL2_WAYS=$$3 +define+PYL2_KIB=$$4 +define+PYL2_MSHRS=$$5 +define+PYL2_DATA_BITS=$$6)

RTL_SOURCES := $(ROOT)/rtl/pkg/pyl2_pkg.sv $(ROOT)/rtl/if/pyl2_dma_if.sv $(ROOT)/rtl/common/pyl2_fifo.sv \
  -F $(ROOT)/rtl/fabric/dma.f
SVA_SOURCES := $(ROOT)/rtl/sva/pyl2_handshake_sva.sv $(ROOT)/rtl/sva/pyl2_fifo_sva.sv \
  -F $(ROOT)/rtl/fabric/dma_sva.f
SOURCES := $(RTL_SOURCES) $(SVA_SOURCES) tb_dma.sv

.PHONY: all lint clean
all: $(addprefix run-,$(CONFIGS))
	@cat $(addprefix $(BUILD)/,$(addsuffix /result.txt,$(CONFIGS))) | \
	  awk '{p += $$1; f += $$3} END {print p " passed, " f " failed"; exit (f > 0)}'

# A configuration whose run gives no summary line counts one failure
run-%:
	@echo "== dma $*"
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert --unroll-count $(UNROLL) -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0" -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	  --top-module tb_dma -Mdir $(BUILD)/$* -o tb_dma $(call defines,$*) $(SOURCES) \
	  > $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; false)
	-$(BUILD)/$*/tb_dma +seed=$(SEED) > $(BUILD)/$*/run.log 2>&1
	@grep -E '^\[' $(BUILD)/$*/run.log | head -20
	@grep -E '^(FAIL|PASS)' $(BUILD)/$*/run.log || true  # one verdict line per test, never cut
	@if grep -qE '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$*/run.log && ! grep -q 'Assertion failed' $(BUILD)/$*/run.log; then \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$*/run.log > $(BUILD)/$*/result.txt; \
	else grep -m5 -iE 'assert|error' $(BUILD)/$*/run.log; echo "0 passed, 1 failed" > $(BUILD)/$*/result.txt; fi
	@echo "$*: $$(cat $(BUILD)/$*/result.txt)"

# Verilator -Wall (RTL, then RTL with checkers) and slang for each configuration
lint: $(addprefix lint-,$(CONFIGS))
lint-%:
	verilator --lint-only -Wall --top-module dma_harness $(call defines,$*) $(ROOT)/rtl/lint/verilator.vlt \
	  $(RTL_SOURCES) dma_harness.sv
	verilator --lint-only -Wall --top-module dma_harness $(call defines,$*) $(ROOT)/rtl/lint/verilator.vlt \
	  $(RTL_SOURCES) $(SVA_SOURCES) dma_harness.sv
	slang --quiet --top dma_harness $(subst +define+,-D,$(call defines,$*)) $(RTL_SOURCES) $(SVA_SOURCES) \
	  dma_harness.sv

clean:
	rm -rf $(BUILD)
