# Bank unit testbench around pyl2_bank (DUT=model: the behavioural reference bank) for the min
# and default builds; runs the tests and prints 'N passed, N failed'. BUILD_ONLY=1 only builds;
# 'make selftest' shows that the checks catch faults planted in the reference bank.

ROOT := $(abspath ../../..)
# loops of more than 4 iterations stay loops in the C++, as in the top-level builds (known issues, ci-time)
UNROLL ?= 4
BUILD ?= $(ROOT)/build/bank_tb
RTL ?= $(ROOT)/rtl
DUT ?= rtl
# the model's hot C++ at -Og: builds and runs 485 CPU s at -O0, 260 s at -Og (at -Os 793 s, -O0 611 s
# before the unrolling change); the slow files and runtime library at -O0
# OPT_SLOW empty (g++ default -O0): a key apart from OPT_FAST's, so ccache keeps both precompiled headers
OPT ?= OPT_FAST=-Og OPT_SLOW= OPT_GLOBAL=-O0

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS
CONFIG_min     := 2 1 4 128 4 256
CONFIG_default := 8 4 16 2048 16 256
CONFIG_odd     := 3 2 12 768 6 128
CONFIG_pnr     := 4 1 8 256 8 128
CONFIGS ?= min default

DIRECTED := smoke hit_after_miss read_shared read_owned write_shared upgrade release \
  release_cross evict_dirty read_after_evict mem_error bad park_behind_fill park_race \
  release_after_fill miss_burst wb_forward merge_join pf_victim_release
RANDOM := random:1 random:2 random:3 random:4 random_hot:1 random_hot:2 random_hot:3 random_stress:1 \
  random_stress:2 random_stress:3 random_fast:1 random_fast:2 random_errors:1 random_errors:2
CMO := cmo_by_address cmo_setway_all cmo_random:1 cmo_random:2 cmo_random_stress:1
TESTS ?= $(DIRECTED) $(RANDOM) $(CMO)

RTL_SOURCES := $(RTL)/pkg/pyl2_pkg.sv $(wildcard $(RTL)/if/*.sv) $(RTL)/common/pyl2_fifo.sv \
  $(RTL)/common/pyl2_rr_arb.sv $(RTL)/common/pyl2_sram_1p.sv $(RTL)/common/pyl2_sram_1r1w.sv \
  -F $(RTL)/arrays/arrays.f -F $(RTL)/pipe/pipe.f -F $(RTL)/mshr/mshr.f -F $(RTL)/pf/pf.f \
  -F $(RTL)/bank/bank.f \
  $(RTL)/sva/pyl2_handshake_sva.sv $(RTL)/sva/pyl2_fifo_sva.sv -F $(RTL)/arrays/arrays_sva.f \
  -F $(RTL)/pipe/pipe_sva.f -F $(RTL)/mshr/mshr_sva.f -F $(RTL)/pf/pf_sva.f \
  -F $(RTL)/bank/bank_sva.f
MODEL_SOURCES := $(RTL)/pkg/pyl2_pkg.sv $(wildcard $(RTL)/if/*.sv)
TB_SOURCES := bank_tb_pkg.sv bank_mem_model.sv $(if $(filter model,$(DUT)),bank_ref_model.sv) bank_tb.sv
SOURCES := $(if $(filter model,$(DUT)),$(MODEL_SOURCES) +define+BANK_MODEL,$(RTL_SOURCES)) $(TB_SOURCES)
TB_DEPS := $(wildcard *.sv *.svh $(RTL)/*/*.sv $(RTL)/*/*.f)

defines = $(shell set -- $(CONFIG_$(1)); \
  echo +define+PYL2_CLIENTS=$$1+PYL2_BANKS=$$2+PYL2_WAYS=$$3+PYL2_KIB=$$4+PYL2_MSHRS=$$5+PYL2_DATA_BITS=$$6)

BINS := $(foreach c,$(CONFIGS),$(BUILD)/$(DUT)-$(c)/Vbank_tb)
MAKEFLAGS += -j2  # the builds side by side, one compile job each

.PHONY: all clean
ifeq ($(BUILD_ONLY),1)
all: $(BINS)
else
all: $(BINS)
	@./run_tests.sh $(BUILD) $(DUT) "$(CONFIGS)" "$(TESTS)"
endif

$(BUILD)/$(DUT)-%/Vbank_tb: $(TB_DEPS)
	@mkdir -p $(BUILD)/$(DUT)-$*
	@echo "build bank_tb $(DUT) $*: $(CONFIG_$*)"
	@verilator --binary --timing --assert --unroll-count $(UNROLL) -j 1 -MAKEFLAGS "$(OPT)" $(VFLAGS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module bank_tb --Mdir $(BUILD)/$(DUT)-$* $(call defines,$*) \
	  $(SOURCES) > $(BUILD)/$(DUT)-$*/build.log 2>&1 || { tail -40 $(BUILD)/$(DUT)-$*/build.log; exit 1; }

clean:
	rm -rf $(BUILD)

# Checks of the testbench itself: the reference bank with a planted fault must fail
# (1 drops ProbeAckData, 2 skips a dirty writeback, 3 skips ProbeI, 4 grants S for E)
.PHONY: selftest
selftest:
	@$(MAKE) --no-print-directory DUT=model CONFIGS=min BUILD_ONLY=1
	@caught=0; for bug in 1 2 3 4; do \
	  if $(BUILD)/model-min/Vbank_tb +test=random +seed=1 +model_bug=$$bug > $(BUILD)/model-min/bug$$bug.log 2>&1; \
	  then echo "FAIL planted fault $$bug not caught"; else echo "PASS planted fault $$bug caught"; caught=$$((caught + 1)); fi; \
	done; echo "$$caught passed, $$((4 - caught)) failed"; [ $$caught -eq 4 ]
