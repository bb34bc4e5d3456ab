BUILD := build

TOP_full   := rb_top
LIST_full  := rtl/rb_full.f
TOP_layout := rb_top_layout
LIST_layout := rtl/rb_layout.f
BUILDS := full layout

SIM_LISTS := rtl/models/models.f $(sort $(wildcard rtl/chk/*.f))
LINT_WAIVERS := $(wildcard rtl/lint_waivers.vlt)

include tools/tools.mk

.PHONY: all lint format-check elab test coverage formal synth pnr block-timing equivalence gate-synth gate-test gate-xreset intake fullload mutants mutants-ci print-sim-wrapper versions clean \
        dumplevel-scurves dumplevel-bpsk dumplevel-jitter dumplevel-pullin dumplevel-outage dumplevel-lobes dumplevel-cn0 sync-search dec-figures \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# lint: Verilator and slang on each shipped build with models and checkers, and the
# Verible format of every RTL and testbench file
lint: format-check $(addprefix lint-,$(BUILDS))

format-check:
	@bad=$$(for file in $$(find rtl dv -name '*.sv' | sort); do \
	  verible-verilog-format --verify "$$file" >/dev/null 2>&1 || echo "$$file"; done); \
	if [ -n "$$bad" ]; then echo "lint: not in Verible format:"; echo "$$bad"; exit 1; fi
	@echo "lint: every file in Verible format"

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module $(TOP_$*) $(LINT_WAIVERS) \
	  -F $(LIST_$*) $(addprefix -F ,$(SIM_LISTS))
	slang --quiet --top $(TOP_$*) -F $(LIST_$*) $(addprefix -F ,$(SIM_LISTS))
	@echo "lint: $* build clean"

# elab: synthesis read of each build, recipe in tools/tools.mk
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call ELAB_RECIPE,$*)

test:
	python3 dv/run_tests.py

print-sim-wrapper:
	@echo $(SIM_WRAPPER)

versions: tool-versions
	@verilator --version
	@slang --version
	@verible-verilog-format --version | head -n 1
	@sby --version
	@yosys -V
	@python3 --version

# coverage: the tests counted in dv/coverage_tests.yaml in Verilator builds with
# line and branch coverage, then the figures and cover points of the passing
# tests; COVERAGE_JOBS defaults to the cores this process may use
COVERAGE_JOBS ?= $(shell nproc)

coverage:
	@status=0; \
	python3 dv/coverage_run.py -j $(COVERAGE_JOBS) $(if $(K),-k '$(K)') || status=1; \
	python3 dv/coverage_summary.py $(BUILD)/coverage || status=1; \
	exit $$status

# synth: the full build at the slow corner, recipe in tools/tools.mk
SYNTH_SDC ?= syn/rb_top.sdc

synth:
	$(SYNTH_RECIPE)

# pnr: every unit of the layout build synthesized alone at that build's sizes,
# placed and routed by the flow from syn/config.mk and syn/layout.sdc, checked
# against its reports, and proved equal to its RTL. rb_lane stands for both
# lanes, which differ in no logic.
PNR_UNITS := dec acq comb lane code sched intake host sync meas loop ring
PNR_THREADS ?= 2
PNR_JOBS ?= 3

PNR_TOP_intake := rb_intake
PNR_TOP_ring   := rb_ring
PNR_TOP_sched  := rb_sched
PNR_TOP_lane   := rb_lane
PNR_TOP_code   := rb_code
PNR_TOP_comb   := rb_comb
PNR_TOP_loop   := rb_loop
PNR_TOP_sync   := rb_sync
PNR_TOP_acq    := rb_acq
PNR_TOP_meas   := rb_meas
PNR_TOP_host   := rb_host
PNR_TOP_dec    := rb_dec

PNR_PARAMETERS_ring  := LANES=2
PNR_PARAMETERS_sched := LANES=2 L1_CHANNELS=4 E5_CHANNELS=4
PNR_PARAMETERS_code  := LANES=2 CHANNELS=8
PNR_PARAMETERS_comb  := LANES=2 L1_CHANNELS=4
PNR_PARAMETERS_meas  := LANES=2 CHANNELS=8
PNR_PARAMETERS_host  := L1_CHANNELS=4 E5_CHANNELS=4 LANES=2 RECORD_INPUTS=5
PNR_PARAMETERS_sync  := CHANNELS=8
PNR_PARAMETERS_dec   := L1_CHANNELS=4 E5_CHANNELS=4 MEM_WORDS=256 JOBS=16

PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: $(addprefix pnr-,$(PNR_UNITS)) $(addprefix layout-,$(PNR_UNITS)) \
        $(addprefix equivalence-,$(PNR_UNITS))

pnr:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)); status=$$?; \
	python3 syn/check_layout.py $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr/$(unit)/flow) || status=1; \
	echo "pnr: $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "pnr: a unit failed, see above"; fi; exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@status=0; \
	$(MAKE) --no-print-directory layout-$* || status=1; \
	$(MAKE) --no-print-directory equivalence-$* || status=1; \
	exit $$status

$(addprefix layout-,$(PNR_UNITS)): layout-%:
	$(call PNR_SYNTH_RECIPE,$*)
	$(call PNR_FLOW_RECIPE,$*)
	python3 syn/check_layout.py $(BUILD)/pnr/$*/flow

# equivalence: each routed unit against its RTL, after make pnr
equivalence: $(addprefix equivalence-,$(PNR_UNITS))

$(addprefix equivalence-,$(PNR_UNITS)): equivalence-%:
	$(call EQUIVALENCE_RECIPE,$*)

# block-timing: the assembled layout build timed flat at both corners, its own
# logic synthesized with the units as boxes, over the routed netlist and
# extracted parasitics of every unit that make pnr left in BLOCK_LAYOUTS;
# recipe in tools/tools.mk
BLOCK_LAYOUTS ?= $(BUILD)/pnr
BLOCK_DIR ?= $(BUILD)/block
BLOCK_RESULT = $(BLOCK_LAYOUTS)/$(1)/flow/results/asap7/$(PNR_TOP_$(1))/base
BLOCK_NETLISTS = $(foreach unit,$(PNR_UNITS),$(call BLOCK_RESULT,$(unit))/6_final.v)
BLOCK_PARASITICS = $(foreach unit,$(PNR_UNITS),$(PNR_TOP_$(unit)) $(call BLOCK_RESULT,$(unit))/6_final.spef)

block-timing:
	$(BLOCK_TIMING_RECIPE)

# gate-test: the layout build's netlist in one top-level test; gate-xreset: the
# same netlist started from unknown state through reset. The gate-level case
# runs a third of the time of top_two_lane, because the netlist simulates far
# slower than the RTL.
GATE_TEST := top_gate_two_lane
GATE_CASE := gate_two_lane
GATE_GEN := dv/gate/gen_gate.py
GATE_MAX_CYCLES := 600000

gate-synth:
	$(GATE_SYNTH_RECIPE)

gate-test:
	$(GATE_TEST_RECIPE)

gate-xreset:
	$(GATE_XRESET_RECIPE)


# formal: proofs at small sizes, up to FORMAL_JOBS at once, each under a wall-time limit; a task
# that does not pass, including one left undecided or cut off, fails the target
FORMAL_TASKS := dma:bmc afifo:bmc sched:commit_cover sched:bmc pick:prove lane:step_cover \
                sched:free_cover sched:free afifo:cover split:bmc lane:step sched:cover dma:cover \
                lane:bmc pick:top sched:commit dma:progress split:finish split:cover pick:cover \
                dec_queue:bmc dec_queue:cover
FORMAL_JOBS ?= 3
FORMAL_TIMEOUT ?= 600

formal:
	@mkdir -p $(BUILD)/formal
	@status=0; $(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) \
	  $(addprefix formal-,$(subst :,.,$(FORMAL_TASKS))) || status=1; \
	for job in $(subst :,_,$(FORMAL_TASKS)); do tail -n 1 $(BUILD)/formal/$$job.log; done; \
	exit $$status

formal-%:
	@proof=$(basename $*); task=$(subst .,,$(suffix $*)); \
	( cd dv/formal/$$proof && timeout $(FORMAL_TIMEOUT) \
	  sby -f -d $(CURDIR)/$(BUILD)/formal/$${proof}_$$task $$proof.sby $$task ) \
	  > $(BUILD)/formal/$${proof}_$$task.log 2>&1; result=$$?; \
	if [ $$result -ne 0 ]; then echo "formal: $$proof $$task did not pass (exit $$result)"; exit 1; fi

# intake: the top-level conditioning tests, then their figures
intake:
	python3 dv/run_tests.py -k '^top_intake_'
	@grep -h '^intake_' $(BUILD)/test/top_intake_*/sim.log

# fullload: the ten-millisecond full-load runs, loops closed and open, then their figures
fullload:
	python3 dv/run_tests.py -k '^top_full_load(_closed)?$$'
	@for run in top_full_load_closed top_full_load; do \
	  echo "$$run:"; grep '^load:' $(BUILD)/test/$$run/sim.log || exit 1; done

# dump-level runs of the combiner and loop in a compiled build, each with a wall-time budget
DUMPLEVEL := python3 dv/dumplevel/run.py
CN0_SETTING := --cn0-threshold 37 --cn0-hysteresis 4 --cn0-avg 7

dumplevel-scurves:
	python3 -m dv.model.dumpgen --cn0 27 --spacing 0.1 --realizations 1000

dumplevel-bpsk:
	$(DUMPLEVEL) bpsk_jitter --trials 32 --ms 1200 --settle 300 --budget 120

dumplevel-jitter:
	$(DUMPLEVEL) altboc_jitter --trials 32 --ms 2000 --settle 400 --budget 180

dumplevel-pullin:
	$(DUMPLEVEL) altboc_pullin --trials 100 --ms 700 --budget 180

dumplevel-outage:
	$(DUMPLEVEL) dr4 --trials 12 $(CN0_SETTING) --budget 180

dumplevel-lobes:
	$(DUMPLEVEL) dr6_boc11 --trials 24 --ms 500 --budget 120
	$(DUMPLEVEL) dr6_sideband --trials 24 --ms 600 --doppler-center -1750 --doppler-span 1250 --budget 120
	$(DUMPLEVEL) dr6_sideband --trials 24 --ms 600 --budget 120

dumplevel-cn0:
	$(DUMPLEVEL) cn0 --trials 64 --ms 2000 --settle 400 $(CN0_SETTING) --cn0-blocks 12 --cn0-channels 12 --cn0-noise 16 --budget 360

# sync-search: Monte Carlo of the secondary-code search on prompt signs at the dump level
sync-search:
	python3 dv/dumplevel/sync_search.py

# dec-figures: the fixed-point decoders against double-precision decoders of the same algorithms
dec-figures:
	python3 dv/model/dec_figures.py

# mutants: every row of the mutant table; mutants-ci: rows of enabled units
mutants:
	python3 dv/mutants/mutants.py run

mutants-ci:
	python3 dv/mutants/mutants.py run --enabled dv/mutants/enabled.txt

clean:
	rm -rf $(BUILD)
