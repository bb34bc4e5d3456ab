# commands of the synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY   ?= poppy
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

SIM_WRAPPER := tools/sim.sh

# the macro models are trusted and stay black boxes in the rule check
MACRO_MODELS := $(sort $(wildcard rtl/models/fakeram7_*.sv))
MACRO_ARGS   := $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

# elab-<build>: read the whole build and refuse latches, loops, undriven and
# multiply driven nets
define ELAB_RECIPE
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP_$(1)) --rules chip --no-latches --portable \
	  $(MACRO_ARGS) -F $(LIST_$(1)) > $(BUILD)/elab/$(1).log 2>&1 \
	  || { cat $(BUILD)/elab/$(1).log; echo "elab: $(1) build refused"; exit 1; }
	@cat $(BUILD)/elab/$(1).log
	@echo "elab: $(1) build clean"
endef

define SYNTH_RECIPE
	@test -f $(SYNTH_SDC) || { echo "synth: no constraints file $(SYNTH_SDC)"; exit 1; }
	tools/synth.sh $(TOP_full) $(LIST_full) $(SYNTH_SDC) $(BUILD)/synth
endef

tool-versions:
	@$(GATESYN) --version
	@$(POPPY) --version
	@$(LAYPNR) --version
	@$(EQCHECK) --version

# layout-<unit>: the unit alone from the full build's sources at the layout
# build's sizes, with the stages kept for the equivalence check, then the flow
# with the place-and-route tool in place of openroad
define PNR_SYNTH_RECIPE
	@rm -rf $(BUILD)/pnr/$(1) && mkdir -p $(BUILD)/pnr/$(1)
	SYNTH_PARAMETERS='$(PNR_PARAMETERS_$(1))' SYNTH_DONT_USE='$(PNR_DONT_USE)' \
	  SYNTH_STAGES=$(CURDIR)/$(BUILD)/pnr/$(1)/synth/stages SYNTH_LAYOUT_DECIDES=1 \
	  NUM_CORES=$(PNR_THREADS) \
	  tools/synth.sh $(PNR_TOP_$(1)) $(LIST_full) syn/layout.sdc $(BUILD)/pnr/$(1)/synth \
	  > $(BUILD)/pnr/$(1)/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/pnr/$(1)/synth.log; echo "pnr: $(1): synthesis failed"; exit 1; }
	@grep -h "FLOW-040" $(BUILD)/pnr/$(1)/synth.log
endef

# The flow's own make runs alone, without the jobs and -k of the calling make,
# because its steps' side files have no rules of their own.
define PNR_FLOW_RECIPE
	@mkdir -p $(BUILD)/pnr/$(1)/flow
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C $(BUILD)/pnr/$(1)/flow \
	  -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(1)/flow \
	  LAYOUT_UNIT=$(PNR_TOP_$(1)) \
	  LAYOUT_NETLIST=$(CURDIR)/$(BUILD)/pnr/$(1)/synth/$(PNR_TOP_$(1)).v \
	  NUM_CORES=$(PNR_THREADS) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  > $(BUILD)/pnr/$(1)/flow.log 2>&1 \
	  || { tail -n 30 $(BUILD)/pnr/$(1)/flow.log; echo "pnr: $(1): the flow stopped"; exit 1; }
endef

# equivalence-<unit>: the routed netlist of the flow against the RTL
define EQUIVALENCE_RECIPE
	@test -f $(BUILD)/pnr/$(1)/flow/results/asap7/$(PNR_TOP_$(1))/base/6_final.v \
	  || { echo "equivalence: $(1): no routed netlist, run make layout-$(1)"; exit 1; }
	NUM_CORES=$(PNR_THREADS) tools/equivalence.sh $(PNR_TOP_$(1)) \
	  $(BUILD)/pnr/$(1)/flow/results/asap7/$(PNR_TOP_$(1))/base/6_final.v \
	  $(BUILD)/pnr/$(1)/synth/stages $(BUILD)/pnr/$(1)/equivalence $(LIST_full) \
	  $(PNR_PARAMETERS_$(1))
endef

# block-timing: the top's own logic with every unit as a box, the boxes fitted
# to the units' routed netlists, then the timing script and its check
BLOCK_LIBRARIES = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*)

define BLOCK_TIMING_RECIPE
	@rm -rf $(BLOCK_DIR) && mkdir -p $(BLOCK_DIR)
	@start=$$(date +%s); status=0; \
	$(GATESYN) --top $(TOP_layout) $(addprefix --lib ,$(BLOCK_LIBRARIES)) --sdc $(SYNTH_SDC) \
	  $(foreach unit,$(PNR_UNITS),--blackbox $(PNR_TOP_$(unit))) \
	  $(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') --threads $(PNR_THREADS) \
	  -F $(LIST_layout) -o $(BLOCK_DIR)/boxes.v > $(BLOCK_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(BLOCK_DIR)/synth.log; echo "block-timing: synthesis of the top failed"; status=1; }; \
	[ $$status -ne 0 ] || python3 syn/block_netlist.py $(BLOCK_DIR)/boxes.v $(BLOCK_DIR)/$(TOP_layout).v \
	  $(BLOCK_NETLISTS) || status=1; \
	[ $$status -ne 0 ] || BLOCK_TOP=$(TOP_layout) \
	  BLOCK_NETLISTS='$(BLOCK_DIR)/$(TOP_layout).v $(BLOCK_NETLISTS)' \
	  BLOCK_PARASITICS='$(BLOCK_PARASITICS)' BLOCK_SDC=$(SYNTH_SDC) REPORTS_DIR=$(BLOCK_DIR) \
	  $(LAYPNR) -no_init -threads $(PNR_THREADS) -exit syn/block_timing.tcl > $(BLOCK_DIR)/timing.log 2>&1 \
	  || { tail -n 20 $(BLOCK_DIR)/timing.log; echo "block-timing: the timing run failed"; status=1; }; \
	python3 syn/check_layout.py --block $(BLOCK_DIR)/6_corners.rpt \
	  --inputs $(BLOCK_NETLISTS) $(filter %.spef,$(BLOCK_PARASITICS)) || status=1; \
	echo "block-timing: $$(( $$(date +%s) - start )) s"; exit $$status
endef

# gate-synth: the layout build's netlist for the gate-level runs
define GATE_SYNTH_RECIPE
	NUM_CORES=$(PNR_THREADS) SYNTH_DONT_USE='$(PNR_DONT_USE)' \
	  tools/synth.sh $(TOP_layout) $(LIST_layout) $(SYNTH_SDC) $(BUILD)/gate/synth
endef

GATE_NETLIST := $(BUILD)/gate/synth/$(TOP_layout).v

# gate-test: the case made by the model's generator GATE_GEN, then the
# top-level testbench against the netlist
define GATE_TEST_RECIPE
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist, run make gate-synth"; exit 1; }
	@rm -rf $(BUILD)/gate/$(GATE_TEST) && mkdir -p $(BUILD)/gate/$(GATE_TEST)
	cd $(BUILD)/gate/$(GATE_TEST) && RB_ROOT=$(CURDIR) \
	  python3 $(CURDIR)/$(GATE_GEN) --case $(GATE_CASE) --out case > gen.log 2>&1
	NUM_CORES=$(PNR_THREADS) tools/gate_sim.sh $(BUILD)/gate/$(GATE_TEST) dv/gate/gate_test.f tb_top \
	  $(GATE_NETLIST) 2 +case=case +max_cycles=$(GATE_MAX_CYCLES)
endef

# gate-xreset: the netlist from unknown state through reset
define GATE_XRESET_RECIPE
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist, run make gate-synth"; exit 1; }
	NUM_CORES=$(PNR_THREADS) tools/gate_sim.sh $(BUILD)/gate/xreset dv/gate/gate_xreset.f \
	  tb_gate_xreset $(GATE_NETLIST) 1
endef
