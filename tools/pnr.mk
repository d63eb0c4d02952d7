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
	@PNR_MAX_CELLS=$(or $(PNR_CELLS_$*),$(PNR_MAX_CELLS),40000) \
	  tools/pnr_unit.sh $* $(PNR_TOP_$*) $(PNR_LIST_$*) $(PNR_BUILD)/$* $(PNR_PARAMS_$*)
