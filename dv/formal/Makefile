# Formal checks: k-induction proofs of the line lock, the directory decision and grant delivery, bounded model
# checks of one bank (SymbiYosys), then the same properties as bound SVA in the bank testbench
# under Verilator (min build). Any task that does not pass fails.

ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/formal
# make formal (CI): the proofs that close within minutes
PROVE ?= lock.lock2 dir.prove dir.cover grant.lemmas grant.wait_ind grant.pool_ind grant.cover  # file.task of the
# unbounded proofs and their covers
TASKS ?= progress safety mshr4 cover  # bank.sby tasks (bounded)
# make formal-deep (not in CI): the long proofs (README.rst, with the assume-guarantee MSHR
# completion, lock.progress), the victim-choice trace and the random walk that finds the
# evict-refill cover traces; the completion attempts and the eviction covers (bank.sby
# progress_ind, progress_pdr, progress_deep, progress3, cover_evict, reach_one, reach_two), the
# grant bounds by pdr (grant.sby prove, prove_fast, pool_fast, fill_pdr), grant.pool_cover and
# lock.progress_fill do not end within their timeouts and are run by hand
DEEP_PROVE ?= lock.lock4 lock.cover lock.progress grant.fill_ind grant.fill_cover grant.fill_retry_ind \
  grant.fill_retry_cover
DEEP_TASKS ?=
# bank.sby tasks that must fail on the named assertion: a trace that a planted fault changes
DEEP_TRACES ?= victim-ahead
# grant.sby tasks that must fail (bounds below the shortest delivery): the bound checks can fail
TIGHT ?= pool
DEEP_TIGHT ?= fill
WALK := $(BUILD)/walk
SIM_TESTS ?= smoke release_cross evict_dirty upgrade park_race random:1 random_hot:1 random_stress:1
# the checkers are bound through the units' sva lists, which the bank testbench reads
SVA := $(addprefix $(ROOT)/rtl/,arrays/pyl2_dir_sva.sv mshr/pyl2_mshr_line_sva.sv \
  bank/pyl2_bank_progress_sva.sv mshr/pyl2_mshr_file_sva.sv pipe/pyl2_decide_sva.sv)
# grant delivery's checkers live here, with their proof; the bank testbench reads them as an extra file
GRANT_SVA := $(abspath pyl2_grant_sva.sv)
MAKEFLAGS += -j2  # two solvers or builds at a time

.PHONY: all deep proofs sva sva-selftest walk walk-soak victim-ahead clean
all: sva-selftest proofs  # the longest jobs first: the testbench build, then progress

proofs: $(addprefix proof-,$(TASKS)) $(addprefix prove-,$(PROVE)) $(addprefix grant-tight-,$(TIGHT))

deep: $(addprefix prove-,$(DEEP_PROVE)) $(addprefix proof-,$(DEEP_TASKS)) $(DEEP_TRACES) walk \
  $(addprefix grant-tight-,$(DEEP_TIGHT))

# sby exits non-zero on FAIL, UNKNOWN, TIMEOUT or ERROR; the summary names each property
prove-%:
	@mkdir -p $(BUILD)
	sby -f --prefix $(BUILD)/$* $(word 1,$(subst ., ,$*)).sby \
	  $(word 2,$(subst ., ,$*)) > $(BUILD)/$*.log 2>&1 || \
	  { grep -E 'summary|DONE' $(BUILD)/$*.log; exit 1; }
	@grep -E 'summary: (successful|Elapsed clock)|DONE' $(BUILD)/$*.log

proof-%:
	@mkdir -p $(BUILD)
	sby -f --prefix $(BUILD)/bank_$* bank.sby $* > $(BUILD)/bank_$*.log 2>&1 || \
	  { grep -E 'summary|Assert failed|Unreached|DONE' $(BUILD)/bank_$*.log; exit 1; }
	@grep -E 'summary: (engine|Elapsed clock)|DONE' $(BUILD)/bank_$*.log

# victim choice differs without the ahead ways (fault victim_ignores_ahead): passes only when
# bmc3 finds that trace
victim-ahead:
	@mkdir -p $(BUILD)
	! sby -f --prefix $(BUILD)/bank bank.sby victim_ahead > $(BUILD)/bank_victim_ahead.log 2>&1
	grep -q 'DONE (FAIL' $(BUILD)/bank_victim_ahead.log
	grep -E 'failed assertion .*victim_same_without_ahead' $(BUILD)/bank_victim_ahead.log

# grant delivery with bounds of 3 (fill) and 2 (pool) cycles: passes only when bmc3 finds the
# trace of the named bound
grant-tight-%:
	@mkdir -p $(BUILD)
	! sby -f --prefix $(BUILD)/grant grant.sby tight_$* > $(BUILD)/grant_tight_$*.log 2>&1
	grep -q 'DONE (FAIL' $(BUILD)/grant_tight_$*.log
	grep -E 'failed assertion .*$(if $(filter fill,$*),fill_grants,pool_done)_in_bound' \
	  $(BUILD)/grant_tight_$*.log

# the bank testbench's own dependencies do not list the checkers here
sva:
	@bin=$(BUILD)/bank_tb/rtl-min/Vbank_tb; \
	  if [ -e $$bin ] && [ -n "$$(find $(SVA) $(GRANT_SVA) -newer $$bin)" ]; then rm -f $$bin; fi
	$(MAKE) -C $(ROOT)/dv/unit/bank BUILD=$(BUILD)/bank_tb CONFIGS=min TESTS="$(SIM_TESTS)" \
	  VFLAGS="$(GRANT_SVA)"

# The bound checkers must be able to fail: with a 30-cycle bound the random test trips
# acquire_done_in_bound, inclusion without the fill entries' images trips
# directory_includes_holders, and bounds of 3 and 2 cycles trip fill_grants_in_bound and
# pool_done_in_bound (same build as sva)
sva-selftest: sva
	! $(BUILD)/bank_tb/rtl-min/Vbank_tb +test=random +seed=1 +sva_done_bound=30 \
	  > $(BUILD)/sva_selftest.log 2>&1
	grep -q 'acquire_done_in_bound' $(BUILD)/sva_selftest.log
	! $(BUILD)/bank_tb/rtl-min/Vbank_tb +test=random +seed=1 +sva_incl_no_fill \
	  > $(BUILD)/sva_selftest_incl.log 2>&1
	grep -q 'directory_includes_holders' $(BUILD)/sva_selftest_incl.log
	! $(BUILD)/bank_tb/rtl-min/Vbank_tb +test=random +seed=1 +sva_fill_bound=3 \
	  > $(BUILD)/sva_selftest_fill.log 2>&1
	grep -q 'fill_grants_in_bound' $(BUILD)/sva_selftest_fill.log
	! $(BUILD)/bank_tb/rtl-min/Vbank_tb +test=random +seed=1 +sva_pool_bound=2 \
	  > $(BUILD)/sva_selftest_pool.log 2>&1
	grep -q 'pool_done_in_bound' $(BUILD)/sva_selftest_pool.log

# Random walk of the bank harness (pyl2_formal_bank_rand.sv, 3 lines): the shortest trace found
# of two evict-refill sequences (seed and rates fixed), the longest waits over 480 walks of 3,000
# cycles, and a selftest: probes left unanswered must trip the harness's probe-answer assumption
WALK_COVER ?= +seed=200 +a=30 +m=100 +rel=80 +silent=0 +active=1 +outstanding=2
# the harness's probe-answer assumption (both clients at the default rates get probed)
PROBE_WAIT_LINE = $(shell grep -n 'assume .probe_wait_q' pyl2_formal_bank.sv | cut -d: -f1)
walk:
	@mkdir -p $(WALK)
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module pyl2_formal_bank_rand -F build.f pyl2_formal_bank_rand.sv -DPYL2_MSHRS=2 \
	  -Mdir $(WALK)/obj > $(WALK)/build.log 2>&1 || { tail -20 $(WALK)/build.log; exit 1; }
	$(WALK)/obj/Vpyl2_formal_bank_rand $(WALK_COVER) > $(WALK)/cover.log 2>&1
	grep 'evict-refill 2 at step 69$$' $(WALK)/cover.log
	! $(WALK)/obj/Vpyl2_formal_bank_rand +seed=1 +skip_probe > $(WALK)/selftest.log 2>&1
	grep -q 'pyl2_formal_bank.sv:$(PROBE_WAIT_LINE): Assertion failed' $(WALK)/selftest.log
	@rm -f $(WALK)/waits.log; for a in 10 30 60 100; do for rel in 0 10 30; do \
	  for seed in $$(seq 1 40); do \
	    $(WALK)/obj/Vpyl2_formal_bank_rand +seed=$$seed +a=$$a +m=50 +rel=$$rel +silent=5 \
	      +cycles=3000 +to_end > $(WALK)/one.log 2>&1 || { cat $(WALK)/one.log; exit 1; }; \
	    grep 'longest wait' $(WALK)/one.log >> $(WALK)/waits.log || exit 1; \
	  done; done; done
	@test $$(grep -c 'longest wait' $(WALK)/waits.log) -eq 480
	@echo "longest wait over 480 walks: $$(awk '{print $$NF}' $(WALK)/waits.log | sort -n | tail -1)"

# By hand: 960 walks of 3,000 cycles on four lines with MSHRS 2 and 4, every harness assertion
# on (acquire bound 255); prints the longest wait of each
walk-soak: $(addprefix walk-soak-,2 4)
walk-soak-%:
	@mkdir -p $(WALK)/soak$*
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module pyl2_formal_bank_rand -GLINES_USED=4 -F build.f pyl2_formal_bank_rand.sv \
	  -DPYL2_MSHRS=$* -Mdir $(WALK)/soak$*/obj > $(WALK)/soak$*/build.log 2>&1 || \
	  { tail -20 $(WALK)/soak$*/build.log; exit 1; }
	@rm -f $(WALK)/soak$*/waits.log; for a in 10 30 60 100; do for rel in 0 10 30; do \
	  for m in 20 80; do for seed in $$(seq 1 40); do \
	    $(WALK)/soak$*/obj/Vpyl2_formal_bank_rand +seed=$$seed +a=$$a +m=$$m +rel=$$rel \
	      +silent=5 +cycles=3000 +to_end > $(WALK)/soak$*/one.log 2>&1 || \
	      { cat $(WALK)/soak$*/one.log; exit 1; }; \
	    grep 'longest wait' $(WALK)/soak$*/one.log >> $(WALK)/soak$*/waits.log || exit 1; \
	  done; done; done; done
	@test $$(grep -c 'longest wait' $(WALK)/soak$*/waits.log) -eq 960
	@echo "MSHRS $*, 4 lines: longest wait over 960 walks: \
	  $$(awk '{print $$NF}' $(WALK)/soak$*/waits.log | sort -n | tail -1)"

clean:
	rm -rf $(BUILD)
