# Standalone synthesis of the risk arithmetic modules at the slow ASAP7 corner.
# Use from the repository root: make -f tools/arith.mk synth-arith
# Each module is built alone against syn/arith/arith.sdc, and the run fails
# unless the synthesis estimate reports the 2560 ps clock met.

ARITH_BUILD   ?= build/arith
ARITH_MODULES ?= alb_notional_mul alb_mod_check alb_collar_check alb_recip_div alb_token_refill
ARITH_SOURCES  = rtl/common/alb_ptr_pkg.sv $(shell cat rtl/risk/arith/arith.f)
ARITH_SDC      = syn/arith/arith.sdc

ASAP7_NLDM    ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ARITH_LIBS     = $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ARITH_DONT_USE = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

GATESYN       ?= gatesyn
ARITH_THREADS ?= $(shell nproc)

.PHONY: synth-arith
synth-arith: $(addprefix $(ARITH_BUILD)/,$(addsuffix .synth.log,$(ARITH_MODULES)))
	@grep -h "FLOW-040" $^ | sed 's/^Note: \[FLOW-040\] //' > $(ARITH_BUILD)/synth_summary.txt
	@for m in $(ARITH_MODULES); do \
	  printf '%-18s %s\n' $$m "$$(grep -h 'FLOW-040' $(ARITH_BUILD)/$$m.synth.log | sed 's/^Note: \[FLOW-040\] //')"; \
	done
	@! grep -L "FLOW-040.*is met" $^ | grep .

$(ARITH_BUILD)/%.synth.log: $(ARITH_SOURCES) $(ARITH_SDC) tools/arith.mk
	@mkdir -p $(ARITH_BUILD)
	$(GATESYN) --top $* \
	  $(addprefix --lib ,$(ARITH_LIBS)) \
	  $(addprefix --dont-use ,$(ARITH_DONT_USE)) \
	  --same-polarity --reset i_rst_n --effort 3 --threads $(ARITH_THREADS) \
	  --sdc $(ARITH_SDC) --stat $(ARITH_BUILD)/$*.stat \
	  -o $(ARITH_BUILD)/$*.netlist.v $(ARITH_SOURCES) > $@ 2>&1 || (cat $@; rm -f $@; false)
