# Deliberate test bugs for the bound checkers: each sed script is applied to a copy of
# the repository and its test must fail with the named assertion or check.

ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/faults
FAULTS := $(sort $(basename $(wildcard *.sed)))
# survivors listed in doc/known_issues.rst: a '# known:' line in the script
KNOWN := $(sort $(basename $(shell grep -l '^\# known:' *.sed)))

.PHONY: all $(FAULTS)
all: $(FAULTS)
	@echo "faults: $(words $(FAULTS)) deliberate bugs run, each caught by its named check except" \
	  "those printed KNOWN above (listed: $(or $(KNOWN),none))"

$(FAULTS):
	@./run_fault.sh $@.sed $(ROOT) $(BUILD)
