# MSHR unit tests (pyl2_mshr, and pyl2_mshr_wr_mux alone): builds and runs a few
# configurations, then sums the results.
ROOT := $(abspath ../../..)
# loops of more than 4 iterations stay loops in the C++, as in the top-level builds (known issues, ci-time)
UNROLL ?= 4
BUILD := $(ROOT)/build/mshr/unit
SEED ?= 1
# C++ at -O0: the runs are short, so compiling is most of the folder's CPU time (-O0 about half of -Os)
# OPT_SLOW empty (g++ default -O0): a key apart from OPT_FAST's, so ccache keeps both precompiled headers
OPT ?= OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS
CONFIG_default := 8 4 16 2048 16 256
CONFIG_min     := 2 1 4 128 4 256
CONFIG_odd     := 3 2 12 768 6 128
CONFIG_max     := 16 8 16 8192 32 256
CONFIGS ?= default min odd  # max on request: make CONFIGS=max

SRCS := $(ROOT)/rtl/pkg/pyl2_pkg.sv $(ROOT)/rtl/if/pyl2_e_if.sv $(ROOT)/rtl/if/pyl2_b_if.sv \
  $(ROOT)/rtl/if/pyl2_dslot_if.sv $(ROOT)/rtl/if/pyl2_mem_if.sv $(ROOT)/rtl/if/pyl2_pipe_mshr_if.sv \
  $(ROOT)/rtl/common/pyl2_fifo.sv $(ROOT)/rtl/common/pyl2_rr_arb.sv $(ROOT)/rtl/common/pyl2_sram_1r1w.sv \
  -F $(ROOT)/rtl/mshr/mshr.f \
  $(ROOT)/rtl/sva/pyl2_handshake_sva.sv $(ROOT)/rtl/sva/pyl2_fifo_sva.sv \
  -F $(ROOT)/rtl/mshr/mshr_sva.f tb_mshr.sv

defines = $(shell set -- $(CONFIG_$(1)); \
  echo +define+PYL2_CLIENTS=$$1 +define+PYL2_BANKS=$$2 +define+PYL2_WAYS=$$3 +define+PYL2_KIB=$$4 \
  +define+PYL2_MSHRS=$$5 +define+PYL2_DATA_BITS=$$6)

.PHONY: all clean
.SECONDARY:
all: $(addprefix run-,$(CONFIGS))
	@cat $(addsuffix /result,$(addprefix $(BUILD)/,$(CONFIGS))) | \
	  awk '{p += $$1; f += $$3} END {print p " passed, " f " failed"; exit (f > 0)}'

$(BUILD)/%/Vtb_mshr: tb_mshr.sv $(ROOT)/rtl/mshr/*.sv $(ROOT)/rtl/pkg/pyl2_pkg.sv
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert --unroll-count $(UNROLL) -MAKEFLAGS "$(OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module tb_mshr --Mdir $(BUILD)/$* -o Vtb_mshr $(call defines,$*) $(SRCS) \
	  > $(BUILD)/$*/build.log 2>&1 || (tail -30 $(BUILD)/$*/build.log; exit 1)

MUX_SRCS := $(ROOT)/rtl/pkg/pyl2_pkg.sv $(ROOT)/rtl/common/pyl2_fifo.sv $(ROOT)/rtl/sva/pyl2_handshake_sva.sv \
  $(ROOT)/rtl/sva/pyl2_fifo_sva.sv \
  $(ROOT)/rtl/mshr/pyl2_mshr_wr_mux.sv tb_wr_mux.sv

$(BUILD)/%/Vtb_wr_mux: tb_wr_mux.sv $(ROOT)/rtl/mshr/pyl2_mshr_wr_mux.sv $(ROOT)/rtl/pkg/pyl2_pkg.sv
	@mkdir -p $(BUILD)/$*/wr_mux
	verilator --binary --timing --assert --unroll-count $(UNROLL) -MAKEFLAGS "$(OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module tb_wr_mux --Mdir $(BUILD)/$*/wr_mux -o ../Vtb_wr_mux $(call defines,$*) $(MUX_SRCS) \
	  > $(BUILD)/$*/build_wr_mux.log 2>&1 || (tail -30 $(BUILD)/$*/build_wr_mux.log; exit 1)

run-%: $(BUILD)/%/Vtb_mshr $(BUILD)/%/Vtb_wr_mux
	@echo "== mshr $*"
	@pass=0; fail=0; \
	for bench in tb_mshr tb_wr_mux; do \
	  log=$(BUILD)/$*/run_$$bench.log; \
	  $(BUILD)/$*/V$$bench +seed=$(SEED) > $$log 2>&1; rc=$$?; \
	  grep -E '^(PASS|FAIL) ' $$log; \
	  grep -E '^\[' $$log | head -20; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -1); \
	  if [ $$rc -ne 0 ] || [ -z "$$line" ] || grep -q 'Assertion failed' $$log; then \
	    grep -E 'Error|Aborting|Assertion' $$log | head -5; line="0 passed, 1 failed"; fi; \
	  pass=$$((pass + $$(echo $$line | cut -d' ' -f1))); fail=$$((fail + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	echo "$$pass passed, $$fail failed" | tee $(BUILD)/$*/result

clean:
	rm -rf $(BUILD)
