# pyl2_cmo unit test: builds and runs a few configurations, then sums the results.
ROOT := $(abspath ../../..)
# loops of more than 4 iterations stay loops in the C++, as in the top-level builds (known issues, ci-time)
UNROLL ?= 4
BUILD ?= $(ROOT)/build/top/unit/cmo
SEED ?= 1

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS
CONFIG_min     := 2 1 4 128 4 256
CONFIG_odd     := 3 2 12 768 6 128
CONFIG_default := 8 4 16 2048 16 256
CONFIGS := min odd default

SRCS := $(ROOT)/rtl/pkg/pyl2_pkg.sv $(ROOT)/rtl/if/pyl2_cmo_if.sv $(ROOT)/rtl/common/pyl2_fifo.sv \
  $(ROOT)/rtl/sva/pyl2_handshake_sva.sv $(ROOT)/rtl/sva/pyl2_fifo_sva.sv \
  -F $(ROOT)/rtl/cmo/cmo.f -F $(ROOT)/rtl/cmo/cmo_sva.f tb_cmo.sv

defines = $(shell set -- $(CONFIG_$(1)); \
  echo +define+PYL2_CLIENTS=$$1 +define+PYL2_BANKS=$$2 +define+PYL2_WAYS=$$3 +define+PYL2_KIB=$$4 \
  +define+PYL2_MSHRS=$$5 +define+PYL2_DATA_BITS=$$6)

.PHONY: all clean
.SECONDARY:
all: $(addprefix run-,$(CONFIGS))
	@cat $(addsuffix /result,$(addprefix $(BUILD)/,$(CONFIGS))) | \
	  awk '{p += $$1; f += $$3} END {print p " passed, " f " failed"; exit (f > 0)}'

$(BUILD)/%/Vtb_cmo: tb_cmo.sv $(ROOT)/rtl/cmo/*.sv $(ROOT)/rtl/if/pyl2_cmo_if.sv $(ROOT)/rtl/pkg/pyl2_pkg.sv
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert --unroll-count $(UNROLL) -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0" \
	  -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_cmo --Mdir $(BUILD)/$* -o Vtb_cmo $(call defines,$*) $(SRCS) \
	  > $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)

run-%: $(BUILD)/%/Vtb_cmo
	@echo "== cmo $*"
	@$(BUILD)/$*/Vtb_cmo +seed=$(SEED) > $(BUILD)/$*/run.log 2>&1; rc=$$?; \
	  grep -E '^(PASS|FAIL|  )' $(BUILD)/$*/run.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/$*/run.log | tail -1); \
	  if [ $$rc -ne 0 ] || [ -z "$$line" ]; then grep -E 'Error|Aborting|Assertion' $(BUILD)/$*/run.log | head -5; line="0 passed, 1 failed"; fi; \
	  echo "$$line" | tee $(BUILD)/$*/result

clean:
	rm -rf $(BUILD)
