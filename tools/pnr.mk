# Layout of each unit (make pnr), outside the per-landing CI. Each unit is
# synthesized by gatesyn, laid out by the stock flow under laypnr, and its
# routed netlist proven equal to the RTL by eqcheck (tools/pnr_unit.sh).

include syn/pnr/units.mk

NUM_CORES     ?= $(shell nproc)
SYNTH_THREADS ?= $(shell nproc)
export NUM_CORES SYNTH_THREADS

PNR_BUILD = $(abspath $(BUILD))/pnr

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

pnr:
	@failed=0; \
	for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$u BUILD=$(BUILD) || failed=1; \
	done; \
	echo "layout results:"; \
	for u in $(PNR_UNITS); do \
	  cat $(PNR_BUILD)/$$u/result.txt 2>/dev/null || echo "pnr $$u: not run"; \
	done; \
	exit $$failed

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@PNR_MAX_CELLS=$(or $(PNR_CELLS_$*),$(PNR_MAX_CELLS),40000) SYNTH_KEEP_REGISTERS=$(PNR_KEEP_REGISTERS_$*) \
	  PNR_X_DONT_CARE=$(PNR_X_DONT_CARE_$*) PNR_CLOCK_SKEW=$(PNR_CLOCK_SKEW_$*) \
	  tools/pnr_unit.sh $* $(PNR_TOP_$*) $(PNR_LIST_$*) $(PNR_BUILD)/$* $(PNR_PARAMS_$*)

# Port timing of every unit from its synthesis alone (make pnr-ports), and
# the SDC additions of the ports that a unit hands over through logic
.PHONY: pnr-ports
pnr-ports:
	@mkdir -p $(PNR_BUILD)/ports
	@for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -s pnr-ports-$$u BUILD=$(BUILD) || exit 1; \
	done
	@python3 syn/pnr/port_delays.py syn/pnr/units.mk $(PNR_BUILD)/ports syn/pnr/ports | tee $(PNR_BUILD)/ports/handed.txt

pnr-ports-%:
	@SYNTH_PORT_REPORT=$(PNR_BUILD)/ports/$*.rpt $(SYNTH_SCRIPT) $(PNR_TOP_$*) $(PNR_LIST_$*) syn/pnr/constraint.sdc \
	  $(PNR_BUILD)/ports/$* $(PNR_PARAMS_$*) > $(PNR_BUILD)/ports/$*.log 2>&1 || { tail -5 $(PNR_BUILD)/ports/$*.log; exit 1; }
