# Deliberate test bugs for the bound checkers: each sed script is applied to a copy of
# the repository and its test must fail with the named assertion.

ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/faults
FAULTS := $(sort $(basename $(wildcard *.sed)))

.PHONY: all $(FAULTS)
all: $(FAULTS)
	@echo "faults: all $(words $(FAULTS)) deliberate bugs caught"

$(FAULTS):
	@./run_fault.sh $@.sed $(ROOT) $(BUILD)
