# Synthesis of one hold buffer of each direction alone (make synth-hold), at
# the default build, with cells and registers counted by submodule

HOLD_BUILD  = $(BUILD)/synth-hold
HOLD_LIST   = syn/hold/hold.f
HOLD_SDC    = syn/hold/hold.sdc
HOLD_PARAMS ?= SESSIONS=64
HOLD_DIRS   = client exchange
HOLD_DIR_client   = DIR=0
HOLD_DIR_exchange = DIR=1

.PHONY: synth-hold
synth-hold:
	@mkdir -p $(HOLD_BUILD)
	@$(foreach d,$(HOLD_DIRS),\
	  { $(SYNTH_SCRIPT) alb_hold_editor $(HOLD_LIST) $(HOLD_SDC) $(HOLD_BUILD)/$(d) $(HOLD_PARAMS) $(HOLD_DIR_$(d)) \
	    > $(HOLD_BUILD)/$(d).log 2>&1 || { tail -20 $(HOLD_BUILD)/$(d).log; exit 1; }; } && \
	  echo "synth-hold $(d): $$(grep -h '^Note: \[FLOW-040\]' $(HOLD_BUILD)/$(d).log | cut -d' ' -f3-)" && \
	  python3 syn/unit_cells.py $(HOLD_BUILD)/$(d)/alb_hold_editor.v > $(HOLD_BUILD)/$(d)/units.rpt && \
	  cat $(HOLD_BUILD)/$(d)/units.rpt && ) true
