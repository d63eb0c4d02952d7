# Layout of one unit on ASAP7 from its synthesized netlist, at both corners.
# The caller sets ALB_UNIT, ALB_TOP, ALB_NETLIST, ALB_MACROS and ALB_ROOT.

export PLATFORM        = asap7
export DESIGN_NAME     = $(ALB_TOP)
export DESIGN_NICKNAME = $(ALB_UNIT)

export SYNTH_NETLIST_FILES = $(ALB_NETLIST)
export SDC_FILE            = $(ALB_ROOT)/syn/pnr/constraint.sdc

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros of the RAM wrappers. Their Liberty views have one corner, which
# serves both.
export ADDITIONAL_LEFS  = $(foreach m,$(ALB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(ALB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(ALB_ROOT)/syn/pnr/macro_orient.tcl

# Floorplan. The order update (logic between two records of 2,524 bits), the
# decision (4,706 pins), the order mover (5,689 pins), the host merger (1,682
# pins), the risk engine's R6 stage (12,456 pins) and its L0 to L2 stages
# (19,847 pins) have dies sized by their pins.
ifeq ($(ALB_UNIT),order_update)
export CORE_UTILIZATION ?= 2.5
endif
ifeq ($(ALB_UNIT),risk_decide)
export CORE_UTILIZATION ?= 0.85
endif
ifeq ($(ALB_UNIT),order_mover)
export CORE_UTILIZATION ?= 10
endif
ifeq ($(ALB_UNIT),host_merger)
export CORE_UTILIZATION ?= 15
endif
ifeq ($(ALB_UNIT),risk_r6)
export CORE_UTILIZATION ?= 2.6
endif
ifeq ($(ALB_UNIT),risk_l0_l2)
export CORE_UTILIZATION ?= 6
endif

# The key table left end-of-line spacing faults on M5 between two nets at 40%
ifeq ($(ALB_UNIT),key_table)
export CORE_UTILIZATION ?= 30
endif

# The order index (158,000 cells) is packed tighter than the rest, so that its
# clock tree and the wires of its probe outputs stay short. Placed at 0.62 it
# left end-of-line spacing violations on M5 that the router could not clear.
ifeq ($(ALB_UNIT),order_index)
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY    ?= 0.60
endif

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
export CORE_MARGIN       = 2

# Margins kept through repair, so that extraction after routing does not
# turn a few picoseconds of estimate into a violation. The exposure unit adds
# its inputs ahead of its first registers and missed there by 16 ps after
# routing with the common margin, so it and the L0 to L2 stages that hold it
# repair against a wider one.
ifneq ($(filter exposure risk_l0_l2,$(ALB_UNIT)),)
export SETUP_SLACK_MARGIN ?= 80
endif
export SETUP_SLACK_MARGIN ?= 20

# The R6 stage's die is sized by its pins, so its clock tree is long, and
# hold repair at its inputs put buffer chains on paths that setup needs. It
# repairs hold without a margin.
ifeq ($(ALB_UNIT),risk_r6)
export HOLD_SLACK_MARGIN ?= 0
endif
export HOLD_SLACK_MARGIN  ?= 20

# Hold repair with a larger buffer budget after the clock tree
export POST_CTS_TCL = $(ALB_ROOT)/syn/pnr/hold_repair.tcl

# Further detailed routing while violations are left
export POST_DETAIL_ROUTE_TCL = $(ALB_ROOT)/syn/pnr/route_again.tcl

# Timing of both corners after extraction
export POST_FINAL_REPORT_TCL = $(ALB_ROOT)/syn/pnr/signoff.tcl
