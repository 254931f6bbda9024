# Pipe unit test: the pipeline with the real arrays and a scripted MSHR side, built
# with Verilator (assertions on) for a few configurations; prints 'N passed, N failed'.

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/pipe
RTL := $(ROOT)/rtl
SEED ?= 1
# C++ at -O0: the runs are short, so compiling is most of the folder's CPU time (-O0 about half of -Os)
# OPT_SLOW empty (g++ default -O0): a key apart from OPT_FAST's, so ccache keeps both precompiled headers
OPT ?= OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0

# name: CLIENTS BANKS WAYS KIB MSHRS DATA_BITS
CONFIG_default := 8 4 16 2048 16 256
CONFIG_min     := 2 1 4 128 4 256
CONFIG_odd     := 3 2 12 768 6 128
CONFIG_solo    := 1 8 4 128 32 256
CONFIGS ?= default min odd solo

SOURCES := $(RTL)/pkg/pyl2_pkg.sv $(RTL)/if/pyl2_acand_if.sv $(RTL)/if/pyl2_c_if.sv \
  $(RTL)/if/pyl2_dslot_if.sv $(RTL)/if/pyl2_tagdir_if.sv $(RTL)/if/pyl2_data_if.sv \
  $(RTL)/if/pyl2_pipe_mshr_if.sv $(RTL)/common/pyl2_fifo.sv $(RTL)/common/pyl2_rr_arb.sv \
  $(RTL)/common/pyl2_sram_1p.sv $(RTL)/sva/pyl2_handshake_sva.sv $(RTL)/sva/pyl2_fifo_sva.sv \
  -F $(RTL)/arrays/arrays.f -F $(RTL)/arrays/arrays_sva.f \
  -F $(RTL)/pipe/pipe.f -F $(RTL)/pipe/pipe_sva.f pyl2_pipe_tb.sv
TB_DEPS := $(wildcard $(RTL)/arrays/*.sv $(RTL)/pipe/*.sv $(RTL)/common/*.sv $(RTL)/pkg/*.sv \
  $(RTL)/if/*.sv $(RTL)/sva/*.sv *.sv)

defines = $(shell set -- $(CONFIG_$(1)); \
  echo +define+PYL2_CLIENTS=$$1+PYL2_BANKS=$$2+PYL2_WAYS=$$3+PYL2_KIB=$$4+PYL2_MSHRS=$$5+PYL2_DATA_BITS=$$6)

.PHONY: all clean
all: $(foreach c,$(CONFIGS),$(BUILD)/$(c)/Vpyl2_pipe_tb)
	@pass=0; fail=0; \
	for c in $(CONFIGS); do \
	  echo "== pipe $$c"; \
	  $(BUILD)/$$c/Vpyl2_pipe_tb +verilator+seed+$(SEED) > $(BUILD)/$$c/run.log 2>&1; \
	  cat $(BUILD)/$$c/run.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$$c/run.log | tail -1); \
	  if [ -z "$$line" ] || grep -q 'Assertion failed' $(BUILD)/$$c/run.log; then \
	    fail=$$((fail + 1)); echo "FAIL pipe $$c: no result line or an assertion failed"; \
	  else pass=$$((pass + $$(echo $$line | cut -d' ' -f1))); \
	       fail=$$((fail + $$(echo $$line | cut -d' ' -f3))); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

$(BUILD)/%/Vpyl2_pipe_tb: $(TB_DEPS)
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert -j 2 -MAKEFLAGS "$(OPT)" -Wno-fatal -Wno-lint -Wno-style \
	  --top-module pyl2_pipe_tb --Mdir $(BUILD)/$* $(call defines,$*) $(SOURCES) \
	  > $(BUILD)/$*/build.log 2>&1 || { cat $(BUILD)/$*/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
