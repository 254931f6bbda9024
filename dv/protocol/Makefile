# Rumur model checks of the client coherence protocol: `make` runs the reduced configurations of
# pyl2_coherence.m that fit CI (`make eviction` the two-line one), `make full` the long run at 3 clients and 2 lines, `make mutants` the
# deliberately broken copies, each expected to fail.

THREADS ?= 1
JOBS ?= 3
FULL_THREADS ?= 2
# address-space cap of the long run (6.0 GB, beside synthesis and layouts on a shared machine):
# rumur has no memory option, and under the cap its allocator stops the run with "out of memory"
# instead of the kernel killing it
FULL_MEMORY_MB ?= 5720
# the seen set's 2^27 slots (1 GiB) up front, never migrated: rumur takes this figure over 8 bytes
# a slot and 64 a state; 75 % full at 100 million states, more than the cap holds anyway
FULL_RUMUR_OPTS ?= --set-capacity 68719476736
BUILD ?= ../../build/protocol
MODEL := pyl2_coherence.m
CHECK := ./check.sh

# one model, three configurations (README.rst says why)
races_CONFIG := NUM_CLIENTS=3 NUM_LINES=1 DMA_ON=false AMO_ON=true
io_CONFIG := NUM_CLIENTS=3 NUM_LINES=1 DMA_ON=true AMO_ON=false MAX_REQUESTS=2
eviction_CONFIG := NUM_CLIENTS=2 NUM_LINES=2 NUM_MSHRS=1 DMA_ON=false AMO_ON=false PF_ON=false \
  MAX_REQUESTS=2 NUM_GRANTACK=1 NUM_WB=1
# covers out of reach there (prefetch off; a join that meets a parked request needs 3 requests)
eviction_DROP := adopts a prefetch|parks on an open fill
# -O2 halves its run time; the short runs keep -O1, whose compile takes half as long
eviction_OPT := -O2
CONFIGS := races io
# outside `make protocol` (CI): more than CI's CPU budget with merging (README.rst)
LONG_CONFIGS := eviction

MUTANTS := $(sort $(basename $(notdir $(wildcard mutants/*.sed))))
mutant_model = $(shell sed -n 's/^# model: //p' mutants/$(1).sed)

.PHONY: all protocol full mutants clean $(CONFIGS) $(LONG_CONFIGS) $(addprefix mutant-,$(MUTANTS))

# side by side, one thread each (the lowest CPU time)
all protocol:
	@$(MAKE) --no-print-directory -j$(JOBS) $(CONFIGS)

$(CONFIGS) $(LONG_CONFIGS):
	@THREADS=$(THREADS) DROP_COVERS='$($@_DROP)' OPT='$(or $($@_OPT),$(OPT))' $(CHECK) pass $(MODEL) $(BUILD) $@ -- \
	  $($@_CONFIG)

# the requirements' configuration, 3 clients, 2 lines, 2 data values, in one run (README.rst)
full_CONFIG := NUM_CLIENTS=3 NUM_LINES=2 NUM_MSHRS=2 NUM_FILLQ=1 NUM_GRANTACK=2 NUM_WB=2 \
  DMA_ON=false AMO_ON=false PF_ON=true MAX_REQUESTS=6
full:
	@THREADS=$(FULL_THREADS) MEMORY_MB=$(FULL_MEMORY_MB) RUMUR_OPTS='$(FULL_RUMUR_OPTS)' OPT=-O2 \
	  $(CHECK) pass $(MODEL) $(BUILD) $@ -- \
	  $($@_CONFIG)

mutants: $(addprefix mutant-,$(MUTANTS))
	@echo "mutants: all $(words $(MUTANTS)) deliberate bugs caught"

$(addprefix mutant-,$(MUTANTS)): mutant-%:
	@test -n "$(call mutant_model,$*)" || { echo "mutant-$*: FAIL: no '# model:' line"; exit 1; }
	@THREADS=$(THREADS) $(CHECK) fail $(MODEL) $(BUILD) mutant-$* mutants/$*.sed -- \
	  $($(call mutant_model,$*)_CONFIG)

clean:
	rm -rf $(BUILD)
