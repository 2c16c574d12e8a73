# Cassiar-LSU build and test

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

VARIANTS := a b
UNIT_TESTS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/top))))
BUILD := build
JOBS ?= $(shell nproc)
# Tests start longest first, in the order of dv/durations.csv, and each
# worker is handed only one or two at a time
PYTEST := python3 -m pytest -p no:cacheprovider -n $(JOBS) --maxschedchunk 1 --durations=15

.PHONY: all lint test test-units test-top test-top-verilator coverage streams durations elab model formal synth ci clean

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

# Below six cores variant B's top-level suite runs on its Verilator build,
# which takes about half the CPU time, and the Verilator smoke runs are
# left out, to cut the CPU time of the test run on small machines
comma := ,
SMALL_MACHINE := $(shell [ "$(JOBS)" -lt 6 ] && echo 1)
TEST_ENV := $(if $(SMALL_MACHINE),CSL_SIM_B=verilator CSL_VERILATOR_SMOKE=)

# Unit and top-level tests, independent tests in parallel
test:
	-python3 -m dv.spike.flow
	@echo "test: $(JOBS) jobs$(if $(SMALL_MACHINE),$(comma) variant B on the Verilator build)"
	$(TEST_ENV) $(PYTEST) dv/test_units.py dv/mutants dv/tb dv/spike dv/model -q -rfEx --junitxml=$(BUILD)/test-results.xml

test-units:
	$(PYTEST) dv/test_units.py -q

test-top: streams
	$(PYTEST) dv/tb/test_top.py -q

# Top-level tests in the two-state build from random initial state
test-top-verilator: streams
	CSL_SIM=verilator $(PYTEST) dv/tb/test_top.py -q

# Line and branch coverage and the cover points, merged from the points that
# make test leaves: the unit testbenches and the Verilator top-level runs of
# both variants, and the cover points of every top-level run. Both reports
# are printed before the status of either is judged.
coverage:
	@status=0; \
	python3 dv/coverage/report.py || status=1; \
	python3 -m dv.tb.coverage_report $(BUILD)/tb/coverage_a $(BUILD)/tb/coverage_b || status=1; \
	exit $$status

# Keep the CPU times of the last test run as the order of the next
durations:
	test -s $(BUILD)/durations.csv
	cp $(BUILD)/durations.csv dv/durations.csv

# Spike commit logs of the test programs, converted once before the tests read them
streams:
	python3 -m dv.spike.flow

# Protocol models, run outside CI
model:
	$(MAKE) -C model

# Every task of every proof under formal/, one at a time
formal:
	@mkdir -p $(BUILD)/formal
	@failed=""; \
	for file in formal/*.sby; do \
	  name=$$(basename $$file .sby); \
	  for task in $$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$$/d;p}' $$file); do \
	    echo "formal: $$name $$task"; \
	    if (cd formal && nice sby -f $$name.sby -d ../$(BUILD)/formal/$$name-$$task $$task \
	        > ../$(BUILD)/formal/$$name-$$task.log 2>&1); then \
	      echo "formal: $$name $$task passed"; \
	    else \
	      echo "formal: $$name $$task FAILED, see $(BUILD)/formal/$$name-$$task.log"; \
	      grep -h "summary\|DONE" $(BUILD)/formal/$$name-$$task.log | tail -4; \
	      failed="$$failed $$name-$$task"; \
	    fi; \
	  done; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed:$$failed"; exit 1; fi; \
	echo "formal: all proofs passed"

ci: lint elab test

clean:
	rm -rf $(BUILD)

include tools/tools.mk
