# Rumur model checks of the client coherence protocol: `make` runs the three configurations of
# pyl2_coherence.m, `make mutants` runs the deliberately broken copies and expects each to fail.

THREADS ?= 4
BUILD ?= ../../build/protocol
MODEL := pyl2_coherence.m
CHECK := ./check.sh

# one model, three configurations (README.rst says why)
races_CONFIG := NUM_CLIENTS=3 NUM_LINES=1 DMA_ON=false AMO_ON=true
io_CONFIG := NUM_CLIENTS=3 NUM_LINES=1 DMA_ON=true AMO_ON=false
eviction_CONFIG := NUM_CLIENTS=2 NUM_LINES=2 NUM_MSHRS=1 DMA_ON=false AMO_ON=false MAX_REQUESTS=2 \
  NUM_GRANTACK=1 NUM_WB=1
CONFIGS := races io eviction

MUTANTS := $(sort $(basename $(notdir $(wildcard mutants/*.sed))))
mutant_model = $(shell sed -n 's/^# model: //p' mutants/$(1).sed)

.PHONY: all protocol mutants clean $(CONFIGS) $(addprefix mutant-,$(MUTANTS))

all protocol: $(CONFIGS)

$(CONFIGS):
	@THREADS=$(THREADS) $(CHECK) pass $(MODEL) $(BUILD) $@ -- $($@_CONFIG)

mutants: $(addprefix mutant-,$(MUTANTS))
	@echo "mutants: all $(words $(MUTANTS)) deliberate bugs caught"

$(addprefix mutant-,$(MUTANTS)): mutant-%:
	@test -n "$(call mutant_model,$*)" || { echo "mutant-$*: FAIL: no '# model:' line"; exit 1; }
	@THREADS=$(THREADS) $(CHECK) fail $(MODEL) $(BUILD) mutant-$* mutants/$*.sed -- \
	  $($(call mutant_model,$*)_CONFIG)

clean:
	rm -rf $(BUILD)
