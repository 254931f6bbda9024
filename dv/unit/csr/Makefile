# pyl2_csr unit test: builds and runs a few configurations, then sums the results.
ROOT := $(abspath ../../..)
# Verilator's default unrolling: --unroll-count 4 measured no cheaper here (known issues, ci-time)
BUILD ?= $(ROOT)/build/top/unit/csr
SEED ?= 1

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS ADDR_BITS
CONFIG_default := 8 4 16 2048 16 256 40
CONFIG_min     := 2 1 4 128 4 256 32
CONFIG_max     := 16 8 16 8192 32 256 56
CONFIG_odd     := 3 2 12 768 6 128 40
CONFIGS := default min max odd

SRCS := $(ROOT)/rtl/pkg/pyl2_pkg.sv -F $(ROOT)/rtl/csr/csr.f -F $(ROOT)/rtl/csr/csr_sva.f tb_csr.sv
# the header check reaches the block through the register header in REGS_INCLUDE
REGS_INCLUDE ?= $(ROOT)/include
HEADER_SRCS := $(ROOT)/rtl/pkg/pyl2_pkg.sv -F $(ROOT)/rtl/csr/csr.f -F $(ROOT)/rtl/csr/csr_sva.f \
  tb_csr_header.sv csr_header_check.c

defines = $(shell set -- $(CONFIG_$(1)); \
  echo +define+PYL2_CLIENTS=$$1 +define+PYL2_BANKS=$$2 +define+PYL2_WAYS=$$3 +define+PYL2_KIB=$$4 \
  +define+PYL2_MSHRS=$$5 +define+PYL2_DATA_BITS=$$6 +define+PYL2_ADDR_BITS=$$7)

.PHONY: all clean header
.SECONDARY:
all: $(addprefix run-,$(CONFIGS)) $(addprefix run-header-,$(CONFIGS))
	@cat $(addsuffix /result,$(addprefix $(BUILD)/,$(CONFIGS) $(addprefix header-,$(CONFIGS)))) | \
	  awk '{p += $$1; f += $$3} END {print p " passed, " f " failed"; exit (f > 0)}'

$(BUILD)/%/Vtb_csr: tb_csr.sv $(ROOT)/rtl/csr/*.sv $(ROOT)/rtl/pkg/pyl2_pkg.sv
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0" \
	  -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_csr --Mdir $(BUILD)/$* -o Vtb_csr $(call defines,$*) $(SRCS) \
	  > $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)

run-%: $(BUILD)/%/Vtb_csr
	@echo "== csr unit, $*: $(CONFIG_$*)"
	@$(BUILD)/$*/Vtb_csr +seed=$(SEED) > $(BUILD)/$*/run.log 2>&1; rc=$$?; \
	  grep -E '^(PASS|FAIL|  |[a-z_]+: FAIL)' $(BUILD)/$*/run.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/$*/run.log | tail -1); \
	  if [ $$rc -ne 0 ] || [ -z "$$line" ]; then grep -E 'Error|Aborting' $(BUILD)/$*/run.log | head -5; line="0 passed, 1 failed"; fi; \
	  echo "$$line" | tee $(BUILD)/$*/result

$(BUILD)/header-%/Vtb_csr_header: tb_csr_header.sv csr_header_check.c $(REGS_INCLUDE)/pyl2_regs.h \
  $(ROOT)/rtl/csr/*.sv $(ROOT)/rtl/pkg/pyl2_pkg.sv
	@mkdir -p $(BUILD)/header-$*
	verilator --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-I$(REGS_INCLUDE) -Wall -Werror" \
	  --top-module tb_csr_header --Mdir $(BUILD)/header-$* -o Vtb_csr_header $(call defines,$*) $(HEADER_SRCS) \
	  > $(BUILD)/header-$*/build.log 2>&1 || (tail -30 $(BUILD)/header-$*/build.log; exit 1)

run-header-%: $(BUILD)/header-%/Vtb_csr_header
	@echo "== csr header check, $*: $(CONFIG_$*)"
	@$(BUILD)/header-$*/Vtb_csr_header > $(BUILD)/header-$*/run.log 2>&1; rc=$$?; \
	  grep -E '^(PASS|FAIL|  )' $(BUILD)/header-$*/run.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/header-$*/run.log | tail -1); \
	  if [ $$rc -ne 0 ] || [ -z "$$line" ]; then grep -E 'Error|Aborting' $(BUILD)/header-$*/run.log | head -5; line="0 passed, 1 failed"; fi; \
	  echo "$$line" | tee $(BUILD)/header-$*/result

# the header check alone
header: $(addprefix run-header-,$(CONFIGS))
	@cat $(addsuffix /result,$(addprefix $(BUILD)/header-,$(CONFIGS))) | \
	  awk '{p += $$1; f += $$3} END {print p " passed, " f " failed"; exit (f > 0)}'

clean:
	rm -rf $(BUILD)
