# Standalone synthesis of the decimal converter at the slow ASAP7 corner.
# Use from the repository root: make -f tools/decimal.mk synth-decimal
# Two builds, the default (64 sessions, PRICE_SCALE 9) and the smallest
# (8 sessions, PRICE_SCALE 4), each against syn/decimal/decimal.sdc. The run
# prints the worst slack of the netlist as written (buffers that layout adds
# are not in it) and the synthesis estimate of the laid-out block, and fails
# unless the estimate meets the 2560 ps clock.

DECIMAL_BUILD  ?= build/decimal/synth
DECIMAL_LIST    = syn/decimal/decimal.f
DECIMAL_SDC     = syn/decimal/decimal.sdc
DECIMAL_SOURCES = $(shell cat rtl/decimal/decimal.f) rtl/common/alb_ptr_pkg.sv rtl/common/alb_ram_1r1w.sv

DECIMAL_PARAMS_default = SESSIONS=64 PRICE_SCALE=9
DECIMAL_PARAMS_small   = SESSIONS=8 PRICE_SCALE=4

GATESYN ?= gatesyn

.PHONY: synth-decimal
synth-decimal: $(DECIMAL_BUILD)/default.log $(DECIMAL_BUILD)/small.log
	@for b in default small; do \
	  printf '%-8s %s, %s\n' $$b "$$(tr '\n' ' ' < $(DECIMAL_BUILD)/$$b/slack.rpt)" \
	    "$$(grep -h '^Note: \[FLOW-040\]' $(DECIMAL_BUILD)/$$b.log | sed 's/^Note: \[FLOW-040\] //')"; \
	done
	@! grep -L "^Note: \[FLOW-040\].*is met" $^ | grep .

$(DECIMAL_BUILD)/%.log: $(DECIMAL_SOURCES) $(DECIMAL_SDC) $(DECIMAL_LIST) tools/decimal.mk tools/synth.tcl
	@mkdir -p $(DECIMAL_BUILD)
	TMPDIR=/tmp $(GATESYN) tools/synth.tcl alb_decimal $(DECIMAL_LIST) $(DECIMAL_SDC) \
	  $(DECIMAL_BUILD)/$* $(DECIMAL_PARAMS_$*) > $@ 2>&1 || (cat $@; rm -f $@; false)
