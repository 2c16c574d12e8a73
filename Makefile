# Cassiar-LSU build and test

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

VARIANTS := a b
UNIT_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/top))))
BUILD := build

.PHONY: all lint test test-units test-top elab model synth ci clean

all: lint test elab

# Lint every shipped build with both front ends
lint:
	@for v in $(VARIANTS); do \
	  echo "lint: verilator variant $$v"; \
	  verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt -f rtl/csl_lsu_$$v.f \
	    rtl/sim/fakeram7_64x256.sv --top-module csl_lsu || exit 1; \
	  echo "lint: slang variant $$v"; \
	  slang -q --top csl_lsu -Irtl -f rtl/csl_lsu_$$v.f rtl/sim/fakeram7_64x256.sv || exit 1; \
	done
	@echo "lint: clean"

# Unit and top-level tests
test:
	python3 -m pytest dv -q -p no:cacheprovider --junitxml=$(BUILD)/test-results.xml

test-units:
	python3 -m pytest dv/test_units.py -q -p no:cacheprovider

test-top:
	python3 -m pytest dv/tb -q -p no:cacheprovider

# Protocol models, run outside CI
model:
	$(MAKE) -C model

ci: lint elab test

clean:
	rm -rf $(BUILD)

include tools/tools.mk
