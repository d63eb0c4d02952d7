# Albireo-PTR build and test targets

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/arith.mk tools/decimal.mk tools/pnr.mk tools/gates.mk tools/hold.mk

SEED  ?= 1
TEST  ?=
BUILD ?= build

RTL_LIST := rtl/alb_ptr.f
TOP      := alb_ptr

# Parameter ends checked by lint
BUILDS := default small large
PARAMS_default :=
PARAMS_small   := -GSESSIONS=8 -GORDERS=1024 -GINSTRUMENTS=256 -GPRICE_SCALE=4
PARAMS_large   := -GSESSIONS=64 -GORDERS=8192 -GINSTRUMENTS=4096 -GPRICE_SCALE=9

export SIM_RUN SIM_SEED_OPT SIM_TOP_OPT SIM_FAIL_LINE

.PHONY: all lint lint-verilator lint-slang test elab synth mutants coverage formal exposure-long clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@$(foreach b,$(BUILDS),echo "verilator lint, build $(b)" && \
	  verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -f $(RTL_LIST) $(PARAMS_$(b)) && ) true

lint-slang:
	@$(foreach b,$(BUILDS),echo "slang lint, build $(b)" && \
	  slang --quiet --top $(TOP) -f $(RTL_LIST) $(PARAMS_$(b)) && ) true

test:
	@bash dv/regress.sh "$(TEST)" "$(SEED)" "$(BUILD)/test"

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_RUN) --top $(TOP) -f $(RTL_LIST) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	@echo "elab: no latch, loop, undriven or multiply driven net"

# Full-size and smallest builds, timed at the slow corner before placement.
# The units keep their borders so that cells and registers count by unit.
SYNTH_UNITS := alb_framer alb_field_decoder alb_decimal alb_lookup alb_risk alb_hold_editor alb_host

synth:
	@mkdir -p $(BUILD)/synth
	@$(foreach b,default small,\
	  { SYNTH_KEEP="$(SYNTH_UNITS)" $(SYNTH_SCRIPT) $(TOP) $(RTL_LIST) syn/alb_ptr.sdc $(BUILD)/synth/$(b) $(subst -G,,$(PARAMS_$(b))) \
	    > $(BUILD)/synth/$(b).log 2>&1 || { tail -20 $(BUILD)/synth/$(b).log; exit 1; }; } && \
	  echo "synth $(b): netlist as written: $$(tr '\n' ' ' < $(BUILD)/synth/$(b)/slack.rpt)" && \
	  echo "synth $(b): estimate with layout buffering: $$(grep -h '^Note: \[FLOW-040\]' $(BUILD)/synth/$(b).log | cut -d' ' -f3-)" && \
	  python3 syn/unit_cells.py $(BUILD)/synth/$(b)/$(TOP).v > $(BUILD)/synth/$(b)/units.rpt && \
	  cat $(BUILD)/synth/$(b)/units.rpt && ) true

# Line and branch coverage of the RTL with Verilator, and the cover points
coverage:
	@bash cov/run.sh $(BUILD)/cov

# Proofs at small sizes
formal:
	@bash formal/run.sh $(BUILD)/formal

# Exposure against the model at every drained point of 2 million random
# messages, split over parallel seeds; hours of simulation, outside CI
EXPOSURE_MESSAGES ?= 2000000
EXPOSURE_SEEDS    ?= 8
exposure-long:
	@bash dv/exposure_long.sh $(BUILD)/exposure-long $(EXPOSURE_MESSAGES) $(EXPOSURE_SEEDS) $(SEED)

# Deliberate test bugs, each run on a copy against its unit test
mutants:
	@bash dv/mutants/run.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
