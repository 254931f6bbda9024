# pyl2_pf unit test: builds and runs a few configurations, then sums the results.
ROOT := $(abspath ../../..)
# loops of more than 4 iterations stay loops in the C++, as in the top-level builds (known issues, ci-time)
UNROLL ?= 4
BUILD ?= $(ROOT)/build/top/unit/pf
SEED ?= 1

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS ADDR_BITS
CONFIG_default := 8 4 16 2048 16 256 40
CONFIG_min     := 2 1 4 128 4 256 32
CONFIG_odd     := 3 2 12 768 6 128 40
CONFIG_solo    := 1 8 4 128 32 256 40
CONFIG_max     := 16 8 16 8192 32 256 56
CONFIGS := default min odd solo max

SRCS := $(ROOT)/rtl/pkg/pyl2_pkg.sv $(ROOT)/rtl/common/pyl2_rr_arb.sv \
  $(ROOT)/rtl/sva/pyl2_handshake_sva.sv -F $(ROOT)/rtl/pf/pf.f -F $(ROOT)/rtl/pf/pf_sva.f tb_pf.sv

defines = $(shell set -- $(CONFIG_$(1)); \
  echo +define+PYL2_CLIENTS=$$1 +define+PYL2_BANKS=$$2 +define+PYL2_WAYS=$$3 +define+PYL2_KIB=$$4 \
  +define+PYL2_MSHRS=$$5 +define+PYL2_DATA_BITS=$$6 +define+PYL2_ADDR_BITS=$$7)

.PHONY: all clean
.SECONDARY:
all: $(addprefix run-,$(CONFIGS))
	@cat $(addsuffix /result,$(addprefix $(BUILD)/,$(CONFIGS))) | \
	  awk '{p += $$1; f += $$3} END {print p " passed, " f " failed"; exit (f > 0)}'

$(BUILD)/%/Vtb_pf: tb_pf.sv $(ROOT)/rtl/pf/*.sv $(ROOT)/rtl/pkg/pyl2_pkg.sv
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert --unroll-count $(UNROLL) -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0" \
	  -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_pf --Mdir $(BUILD)/$* -o Vtb_pf $(call defines,$*) $(SRCS) \
	  > $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)

run-%: $(BUILD)/%/Vtb_pf
	@echo "== pf $*: $(CONFIG_$*)"
	@$(BUILD)/$*/Vtb_pf +verilator+seed+$(SEED) > $(BUILD)/$*/run.log 2>&1; rc=$$?; \
	  grep -E '^(PASS|FAIL|  |[a-z_0-9]+: FAIL)' $(BUILD)/$*/run.log; \
	  grep -E 'Assertion failed' $(BUILD)/$*/run.log | head -5; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/$*/run.log | tail -1); \
	  if [ $$rc -ne 0 ] || [ -z "$$line" ] || grep -q 'Assertion failed' $(BUILD)/$*/run.log; then \
	    grep -E 'Error|Aborting' $(BUILD)/$*/run.log | head -5; line="0 passed, 1 failed"; fi; \
	  echo "$$line" | tee $(BUILD)/$*/result

clean:
	rm -rf $(BUILD)
