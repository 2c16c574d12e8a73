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

.PHONY: all lint test mutants regress test-units test-top test-top-verilator coverage clean-coverage ci-tests streams durations elab model formal synth ci clean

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

# Test sets. make ci runs the three sets in one parallel session, so that the
# workers stay busy to the end, and then reports coverage from its runs.
TEST_SET := dv/test_units.py dv/tb dv/spike dv/model
MUTANT_SET := dv/mutants
FORMAL_SET := formal/test_formal.py
PYTEST_REPORT = -q -rfEx --junitxml=$(BUILD)/$(1).xml

# Unit and top-level tests, independent tests in parallel. Unit testbenches
# and the top-level runs on Verilator write line and branch coverage points.
test: streams clean-coverage
	@echo "test: $(JOBS) jobs"
	$(PYTEST) $(TEST_SET) $(call PYTEST_REPORT,test-results)

# Each mutant against its test
mutants:
	$(PYTEST) $(MUTANT_SET) $(call PYTEST_REPORT,mutant-results)

# The same tests with more seeds and the long stimulus forms, outside CI
regress: streams clean-coverage
	CSL_LENGTH=regress $(PYTEST) $(TEST_SET) $(call PYTEST_REPORT,regress-results)

test-units:
	$(PYTEST) dv/test_units.py -q

test-top: streams
	$(PYTEST) dv/tb/test_top.py -q

# Top-level tests, all on the Verilator build from random initial state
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
	if [ $$status -eq 0 ]; then echo "coverage: clean"; else echo "coverage: FAILED"; fi; \
	exit $$status

clean-coverage:
	rm -rf $(BUILD)/coverage/dat $(BUILD)/coverage/annotated $(BUILD)/tb/coverage_dat $(BUILD)/tb/coverage_a $(BUILD)/tb/coverage_b

# Lint and elaboration beside every test, mutant and proof in one session,
# then the coverage of its runs. Lint and elaboration run one tool at a time,
# so they share the cores with the test workers rather than go first.
ci:
	@status=0; \
	$(MAKE) -k -j3 -Oline lint elab ci-tests || status=1; \
	$(MAKE) coverage || status=1; \
	exit $$status

ci-tests: streams clean-coverage
	@echo "ci: $(JOBS) jobs"
	$(PYTEST) $(TEST_SET) $(MUTANT_SET) $(FORMAL_SET) $(call PYTEST_REPORT,test-results)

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

# Every task of every proof under formal/, each as its own job (make -j runs
# them side by side). A task passes only when sby reports PASS, so a failure,
# an undecided proof, a time-out or a missing log fails the target. Known
# failures, listed in formal/run_task.py, are left out.
FORMAL_TASKS := $(shell python3 formal/run_task.py --list --passing)
.PHONY: $(addprefix formal-,$(FORMAL_TASKS))

formal: $(addprefix formal-,$(FORMAL_TASKS))
	@echo "formal: all $(words $(FORMAL_TASKS)) tasks passed"

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@python3 formal/run_task.py $(firstword $(subst -, ,$*)) $(subst $(firstword $(subst -, ,$*))-,,$*)

clean:
	rm -rf $(BUILD)

include tools/tools.mk
