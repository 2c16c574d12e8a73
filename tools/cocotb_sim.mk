# Top-level cocotb tests on Poppy, included from tools.mk

.PHONY: test-top-sim
test-top-sim:
	bash tools/sim_tb.sh
