# Tool commands of the sign-off flow: gatesyn (synthesis, elaboration checks)
# and Poppy (simulation). Everything that names them lives in this folder.

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram7_64x256.lib
SYNTH_THREADS ?= $(shell nproc)
SYNTH_VARIANT ?= a

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	@for v in $(VARIANTS); do \
	  echo "elab: gatesyn lint variant $$v"; \
	  gatesyn lint --top csl_lsu --rules chip --no-latches \
	    --ours rtl/sim/fakeram7_64x256.sv -Irtl -f rtl/csl_lsu_$$v.f || exit 1; \
	done
	@echo "elab: clean"

# Synthesis at the slow corner, of the whole block unless SYNTH_TOP names a unit
# (SYNTH_CONFIG=layout takes the reduced queues and tables of the layout)
SYNTH_TOP ?= csl_lsu
SYNTH_CONFIG ?= full
SYNTH_SUFFIX := $(if $(filter layout,$(SYNTH_CONFIG)),_layout)
SYNTH_NAME := $(if $(filter csl_lsu,$(SYNTH_TOP)),$(SYNTH_VARIANT),$(SYNTH_TOP)_$(SYNTH_VARIANT))$(SYNTH_SUFFIX)
synth:
	@mkdir -p $(BUILD)/synth
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	SYNTH_DEFINES="$(if $(SYNTH_SUFFIX),CSL_CFG_LAYOUT)" gatesyn tools/synth.tcl $(SYNTH_TOP) rtl/csl_lsu_$(SYNTH_VARIANT).f $(BUILD)/synth/$(SYNTH_NAME) \
	  $(SYNTH_THREADS) $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) \
	  2>&1 | tee $(BUILD)/synth/synth_$(SYNTH_NAME).log
	@grep -q . $(BUILD)/synth/$(SYNTH_NAME)/$(SYNTH_TOP).v || { echo "synth: no netlist"; exit 1; }
	@grep -q "^synth: worst endpoints" $(BUILD)/synth/synth_$(SYNTH_NAME).log || { echo "synth: no timing report"; exit 1; }
include tools/cocotb_sim.mk

# Layout of every unit of both variants, or of PNR_UNIT alone: synthesis,
# the stock flow on laypnr and eqcheck of the routed netlist
include syn/pnr/units.mk
PNR_UNIT ?=
PNR_LIST := $(or $(PNR_UNIT),$(PNR_UNITS))
pnr_name = $(1)_$(2)$(if $(PNR_DEFINES_$(1)),_reduced)
PNR_NAMES := $(foreach unit,$(PNR_LIST),$(foreach variant,$(PNR_VARIANTS),$(call pnr_name,$(unit),$(variant))))
.PHONY: pnr
pnr:
	@mkdir -p $(BUILD)/pnr
	@rm -f $(BUILD)/pnr/failed
	@$(foreach unit,$(PNR_LIST),$(foreach variant,$(PNR_VARIANTS), \
	  PNR_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" tools/pnr.sh $(call pnr_name,$(unit),$(variant)) \
	    $(unit) $(variant) $(or $(PNR_DEFINES_$(unit)),-) - \
	    || echo $(call pnr_name,$(unit),$(variant)) >> $(BUILD)/pnr/failed;))
	python3 syn/pnr/summary.py $(addprefix $(BUILD)/pnr/,$(PNR_NAMES)) | tee $(BUILD)/pnr/summary.txt
	@if [ -s $(BUILD)/pnr/failed ]; then echo "pnr: failed: $$(tr '\n' ' ' < $(BUILD)/pnr/failed)"; exit 1; fi
	@echo "pnr: every unit passed"

# Gate-level tests of the whole block's netlist of variant A from make synth
# (GATE_CONFIG=layout for the netlist of make synth SYNTH_CONFIG=layout)
GATE_CONFIG ?= full
.PHONY: gate
gate:
	bash tools/sim_gate.sh $(BUILD)/synth/a$(if $(filter layout,$(GATE_CONFIG)),_layout)/csl_lsu.v $(GATE_CONFIG)
