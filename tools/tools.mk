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
