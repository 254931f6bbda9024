# pyl2_mem unit test: builds and runs a few configurations, then sums the results.
ROOT := $(abspath ../../..)
# loops of more than 4 iterations stay loops in the C++, as in the top-level builds (known issues, ci-time)
UNROLL ?= 4
BUILD := $(ROOT)/build/top/unit/mem
SEED ?= 1

# name: BANKS KIB MSHRS DATA_BITS
CONFIG_default := 4 2048 16 256
CONFIG_max     := 8 8192 32 256
CONFIG_pnr     := 1 256 8 128
CONFIG_odd     := 2 768 6 128
CONFIGS := default max pnr odd

SRCS := $(ROOT)/rtl/pkg/pyl2_pkg.sv $(ROOT)/rtl/if/pyl2_mem_if.sv \
  $(ROOT)/rtl/common/pyl2_fifo.sv $(ROOT)/rtl/common/pyl2_rr_arb.sv \
  -F $(ROOT)/rtl/mem/mem.f \
  $(ROOT)/rtl/sva/pyl2_handshake_sva.sv $(ROOT)/rtl/sva/pyl2_fifo_sva.sv \
  -F $(ROOT)/rtl/mem/mem_sva.f tb_mem.sv

defines = $(shell set -- $(CONFIG_$(1)); \
  echo +define+PYL2_BANKS=$$1 +define+PYL2_KIB=$$2 +define+PYL2_MSHRS=$$3 +define+PYL2_DATA_BITS=$$4)

.PHONY: all clean
.SECONDARY:
all: $(addprefix run-,$(CONFIGS))
	@cat $(addsuffix /result,$(addprefix $(BUILD)/,$(CONFIGS))) | \
	  awk '{p += $$1; f += $$3} END {print p " passed, " f " failed"; exit (f > 0)}'

$(BUILD)/%/Vtb_mem: tb_mem.sv $(ROOT)/rtl/mem/*.sv $(ROOT)/rtl/pkg/pyl2_pkg.sv
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert --unroll-count $(UNROLL) -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0" \
	  -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_mem --Mdir $(BUILD)/$* -o Vtb_mem $(call defines,$*) $(SRCS) \
	  > $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)

run-%: $(BUILD)/%/Vtb_mem
	@echo "== mem unit, $*: $(CONFIG_$*)"
	@$(BUILD)/$*/Vtb_mem +seed=$(SEED) > $(BUILD)/$*/run.log 2>&1; rc=$$?; \
	  grep -E '^(PASS|FAIL|  |\[)' $(BUILD)/$*/run.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/$*/run.log | tail -1); \
	  if [ $$rc -ne 0 ] || [ -z "$$line" ]; then grep -E 'Error|Aborting' $(BUILD)/$*/run.log | head -5; line="0 passed, 1 failed"; fi; \
	  echo "$$line" | tee $(BUILD)/$*/result

clean:
	rm -rf $(BUILD)
