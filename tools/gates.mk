# Gate-level test of the smallest build (make gates). gatesyn builds the top
# with its units kept, and Poppy runs one top-level test on that netlist with
# the kit's cell models, from X and with timing checks off. The default test
# is gap_fill because it sends beats on all four stream outputs, and the run
# fails unless each of them and both AXI4-Lite responses were checked.

GATES_BUILD  = $(abspath $(BUILD))/gates
GATES_TEST  ?= gap_fill
GATES_SEED  ?= 1
GATES_PARAMS = SESSIONS=8 ORDERS=1024 INSTRUMENTS=256 PRICE_SCALE=4
ASAP7_CELLS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: gates
gates:
	@mkdir -p $(GATES_BUILD)
	@SYNTH_KEEP="$(SYNTH_UNITS)" $(SYNTH_SCRIPT) $(TOP) $(RTL_LIST) syn/alb_ptr.sdc $(GATES_BUILD)/synth $(GATES_PARAMS) \
	  > $(GATES_BUILD)/synth.log 2>&1 || { tail -20 $(GATES_BUILD)/synth.log; exit 1; }
	@# The netlist has no parameters; the testbench sets them, so they are declared unused
	@header=$$(printf 'parameter int unsigned %s, ' $(GATES_PARAMS)); \
	  sed "0,/^module $(TOP) *(/s//module $(TOP) #($${header%, }) (/" \
	  $(GATES_BUILD)/synth/$(TOP).hier.v > $(GATES_BUILD)/$(TOP)_gates.v
	@grep -q '^module $(TOP) #(' $(GATES_BUILD)/$(TOP)_gates.v || { echo "gates: no module $(TOP) in the netlist"; exit 1; }
	@{ ls $(ASAP7_CELLS)/*RVT*.v | sed 's/^/-v /'; echo "-v $(ASAP7_CELLS)/empty.v"; \
	   echo "-f rtl/common/asap7/models.f"; echo "$(GATES_BUILD)/$(TOP)_gates.v"; \
	   echo "dv/gates/alb_gates_known.sv"; echo "rtl/common/alb_ptr_pkg.sv"; echo "+incdir+dv/tb"; echo "+incdir+dv/tests"; \
	   echo "dv/tb/alb_tb_if.sv"; echo "dv/tb/alb_tb_pkg.sv"; echo "dv/tb/tb.sv"; } > $(GATES_BUILD)/gates.f
	@$(SIM) sim -f $(GATES_BUILD)/gates.f --top tb --seed $(GATES_SEED) -nospecify +TEST=$(GATES_TEST) \
	  $(addprefix -G,$(GATES_PARAMS)) > $(GATES_BUILD)/sim.log 2>&1; rc=$$?; \
	  n='[1-9][0-9]*'; \
	  if [ $$rc -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed' $(GATES_BUILD)/sim.log && \
	     ! grep -qE '$(SIM_FAIL_LINE)' $(GATES_BUILD)/sim.log && \
	     grep -qE "^gates: control outputs checked in $$n cycles" $(GATES_BUILD)/sim.log && \
	     grep -qE "^gates: fields checked on $$n exchange, $$n client, $$n copy and $$n admin beats, $$n write and $$n read responses" $(GATES_BUILD)/sim.log; then \
	    echo "gates: $(GATES_TEST) passes on the netlist; $$(grep -E '^gates: ' $(GATES_BUILD)/sim.log | paste -sd ' ')"; \
	  else \
	    echo "gates: FAIL, rc=$$rc (see $(GATES_BUILD)/sim.log)"; tail -20 $(GATES_BUILD)/sim.log; exit 1; \
	  fi
