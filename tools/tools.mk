# Commands of the simulator and the synthesis tool, for the project Makefile

# Simulator: compile and run in one step; exits non-zero on $error or a failed assertion
SIM          ?= poppy
SIM_RUN       = $(SIM) sim
SIM_SEED_OPT  = --seed
SIM_TOP_OPT   = --top
# Lines that the simulator prints for $error, $fatal and a failed assertion
SIM_FAIL_LINE = ^(ERROR|FATAL):
# Random start state of the top's registers, drawn from each run's seed (put in for @SEED@)
SIM_RANDOM_STATE_OPT = --two-state=random:@SEED@ --two-state-module alb_ptr
export SIM_RANDOM_STATE_OPT

# Elaboration check: no latch, no combinational loop, no undriven or multiply driven net
SYNTH        ?= gatesyn
ELAB_RUN      = $(SYNTH) lint --rules chip --no-latches

.PHONY: tools-check
tools-check:
	@command -v $(SIM) >/dev/null || { echo "missing simulator: $(SIM)"; exit 1; }
	@command -v $(SYNTH) >/dev/null || { echo "missing synthesis tool: $(SYNTH)"; exit 1; }

# Synthesis on the ASAP7 slow corner: top, file list, SDC, output folder, parameters
SYNTH_SCRIPT  = TMPDIR=/tmp $(SYNTH) tools/synth.tcl

# Loop writes that Verilator loses when it keeps a loop rolled (tools/README.rst)
.PHONY: sim-cases
sim-cases:
	@SIM=$(SIM) bash tools/sim_cases/run.sh $(BUILD)/sim_cases
