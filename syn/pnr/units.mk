# Units laid out alone, each with its top, file list and parameters. Blocks
# past 40,000 cells are taken at their smallest parameters or split into
# their submodules, and the few that neither brings under it name a limit of
# their own.

PNR_UNITS ?= framer collar_check token_refill recip_div notional_mul mod_check decimal field_decoder refseq_map \
             editor hold_writer hold_sched hold_egress hold_sched_x hold_egress_x hold_pages \
             host_regs host_reject host_tx host_admin host_merger host_report host_counters host_hash host_copy \
             exposure free_list session_state risk_l0_l2 risk_r6 order_update risk_numbers risk_arith \
             issue order_index key_table order_mover order_forward risk_decide

PNR_TOP_framer        := alb_framer
PNR_LIST_framer       := syn/front/front.f
PNR_PARAMS_framer     := SESSIONS=8

PNR_TOP_collar_check  := alb_collar_check
PNR_LIST_collar_check := syn/pnr/arith.f

PNR_TOP_token_refill  := alb_token_refill
PNR_LIST_token_refill := syn/pnr/arith.f

PNR_TOP_recip_div     := alb_recip_div
PNR_LIST_recip_div    := syn/pnr/arith.f

PNR_TOP_notional_mul  := alb_notional_mul
PNR_LIST_notional_mul := syn/pnr/arith.f

PNR_TOP_mod_check     := alb_mod_check
PNR_LIST_mod_check    := syn/pnr/arith.f

PNR_TOP_decimal       := alb_decimal
PNR_LIST_decimal      := syn/decimal/decimal.f
PNR_PARAMS_decimal    := SESSIONS=8 PRICE_SCALE=4

PNR_TOP_field_decoder    := alb_field_decoder
PNR_LIST_field_decoder   := syn/front/front.f
PNR_PARAMS_field_decoder := SESSIONS=8

PNR_TOP_refseq_map    := alb_refseq_map
PNR_LIST_refseq_map   := syn/pnr/refseq.f
PNR_PARAMS_refseq_map := SESSIONS=8

# The hold buffer and editor of one direction and the host unit are past
# 40,000 cells even at the smallest build, so their submodules go alone.
PNR_TOP_editor        := alb_editor
PNR_LIST_editor       := syn/editor/editor.f
PNR_PARAMS_editor     := SESSIONS=8 OUTPUT=1

PNR_TOP_hold_writer    := alb_hold_writer
PNR_LIST_hold_writer   := syn/hold/hold.f
PNR_PARAMS_hold_writer := SESSIONS=8

PNR_TOP_hold_sched     := alb_hold_sched
PNR_LIST_hold_sched    := syn/hold/hold.f
PNR_PARAMS_hold_sched  := SESSIONS=8

PNR_TOP_hold_egress    := alb_hold_egress
PNR_LIST_hold_egress   := syn/hold/hold.f
PNR_PARAMS_hold_egress := SESSIONS=8
# The egress comes to about 42,000 cells, just past the common limit
PNR_CELLS_hold_egress  := 45000

# The exchange direction's scheduler runs without interleaving and its egress
# has the exchange direction's framing. The writer has no parameter of its
# direction, so its one layout serves both.
PNR_TOP_hold_sched_x    := alb_hold_sched
PNR_LIST_hold_sched_x   := syn/hold/hold.f
PNR_PARAMS_hold_sched_x := SESSIONS=8 INTERLEAVE=0

PNR_TOP_hold_egress_x    := alb_hold_egress
PNR_LIST_hold_egress_x   := syn/hold/hold.f
PNR_PARAMS_hold_egress_x := SESSIONS=8 DIR=1
PNR_CELLS_hold_egress_x  := 45000

PNR_TOP_hold_pages    := alb_hold_pages
PNR_LIST_hold_pages   := syn/hold/hold.f

PNR_TOP_host_regs     := alb_host_regs
PNR_LIST_host_regs    := syn/host/host.f
PNR_PARAMS_host_regs  := SESSIONS=8 ORDERS=1024 INSTRUMENTS=256 PRICE_SCALE=4

PNR_TOP_host_reject    := alb_host_reject
PNR_LIST_host_reject   := syn/host/host.f
PNR_PARAMS_host_reject := SESSIONS=8

PNR_TOP_host_tx       := alb_host_tx
PNR_LIST_host_tx      := syn/host/host.f
PNR_PARAMS_host_tx    := SESSIONS=8

PNR_TOP_host_admin    := alb_host_admin
PNR_LIST_host_admin   := syn/host/host.f

PNR_TOP_host_merger   := alb_host_merger
PNR_LIST_host_merger  := syn/host/host.f

PNR_TOP_host_report   := alb_host_report
PNR_LIST_host_report  := syn/host/host.f

PNR_TOP_host_counters  := alb_host_counters
PNR_LIST_host_counters := syn/host/host.f

PNR_TOP_host_hash     := alb_host_hash
PNR_LIST_host_hash    := syn/host/host.f

# The copy port sits in the top, beside the host unit
PNR_TOP_host_copy     := alb_host_copy
PNR_LIST_host_copy    := syn/host/host.f

# The risk engine is past 40,000 cells; its arithmetic is above, and the
# exposure stages and the free list of order indices go alone.
#
# The exposure unit, the session state and the decision sit inside the L0 to
# L2 stages, and that layout signs off their ports. Laid out alone they keep
# the common 200 ps at every port, so their own layouts check the paths that
# stay inside each of them.
PNR_TOP_exposure      := alb_exposure
PNR_LIST_exposure     := syn/pnr/pipe.f
PNR_PARAMS_exposure   := INSTRUMENTS=256

PNR_TOP_free_list     := alb_free_list
PNR_LIST_free_list    := syn/pnr/pipe.f
PNR_PARAMS_free_list  := ORDERS=1024

# Risk units below the engine, at the smallest build. The order update has no
# clock, so its ports are timed against the clock of the constraints alone.
PNR_TOP_session_state    := alb_session_state
PNR_LIST_session_state   := syn/pnr/pipe.f
PNR_PARAMS_session_state := SESSIONS=8 RELEASE_DELAY=14

# The exposure unit, the session state and the decision together, so that a
# path that crosses the decision from the exposure unit into the session state
# is timed whole rather than shared out by port delays. Its own ports take the
# delays of the order forwarding, order index and free list.
PNR_TOP_risk_l0_l2       := alb_risk_l0_l2
PNR_LIST_risk_l0_l2      := syn/pnr/pipe.f
PNR_PARAMS_risk_l0_l2    := SESSIONS=8 INSTRUMENTS=256
PNR_CELLS_risk_l0_l2     := 80000
# Its port delays are counted from the clock at one of its registers, which
# stands for the others only while the skew between them is small. Unbounded,
# its tree had 265 ps of skew.
PNR_CLOCK_SKEW_risk_l0_l2 := 100

PNR_TOP_risk_r6          := alb_risk_r6
PNR_LIST_risk_r6         := syn/pnr/pipe.f

PNR_TOP_order_update     := alb_order_update
PNR_LIST_order_update    := syn/pnr/pipe.f

# Two 16-deep FIFOs of number records, with no parameter to shrink them, so
# the unit gets a higher cell limit instead of being split
PNR_TOP_risk_numbers     := alb_risk_numbers
PNR_LIST_risk_numbers    := syn/pnr/pipe.f
PNR_CELLS_risk_numbers   := 60000

# The arithmetic of the risk engine together (64,687 cells), with every unit
# of its own also laid out alone above
PNR_TOP_risk_arith       := alb_risk_arith
PNR_LIST_risk_arith      := syn/pnr/pipe.f
PNR_CELLS_risk_arith     := 75000

PNR_TOP_order_forward    := alb_order_forward
PNR_LIST_order_forward   := syn/pnr/pipe.f
PNR_PARAMS_order_forward := ORDERS=1024

PNR_TOP_risk_decide      := alb_risk_decide
PNR_LIST_risk_decide     := syn/pnr/pipe.f
PNR_PARAMS_risk_decide   := SESSIONS=8 INSTRUMENTS=256

# Lookup units at the smallest build; the key tables as the symbol table

# The issue stage is 70,400 cells at its smallest build, and its one
# submodule (the reciprocal divider) is laid out alone already, so it gets a
# higher cell limit
PNR_TOP_issue            := alb_issue
PNR_LIST_issue           := syn/pnr/lookup.f
PNR_PARAMS_issue         := SESSIONS=8 WINDOW=32
PNR_CELLS_issue          := 80000
# Its registers keep their RTL names through synthesis, with no retiming, and
# the values that its RTL leaves open may take any value in the equivalence
# check: a read past the end of the seven-entry record queue, which the count
# never lets through, and choices in the reciprocal dividers that the
# reference leaves as x where no arm applies. Without these the proof ends
# undecided.
PNR_KEEP_REGISTERS_issue := 1
PNR_X_DONT_CARE_issue    := 1

# The order index has no submodule but its RAMs, and its logic (claims by
# tag, the write window and the stash) does not shrink with ORDERS, and it is
# still about 158,000 cells at 256 orders. We lay it out at 256 orders,
# below the smallest build, because that cuts its register-file macros from
# 128 to 32 and the die with them, and give it a limit of its own.
PNR_TOP_order_index      := alb_order_index
PNR_LIST_order_index     := syn/pnr/lookup.f
PNR_PARAMS_order_index   := ORDERS=256 WINDOW=32
PNR_CELLS_order_index    := 170000
# Its probe outputs leave through most of a cycle of logic, and an unbounded
# tree gave their launching registers the late end of 293 ps of skew (up to
# 584 ps of latency), so its skew is bounded (ps)
PNR_CLOCK_SKEW_order_index := 100

PNR_TOP_key_table        := alb_key_table
PNR_LIST_key_table       := syn/pnr/lookup.f
PNR_PARAMS_key_table     := BUCKETS=128 INDEX_W=8

PNR_TOP_order_mover      := alb_order_mover
PNR_LIST_order_mover     := syn/pnr/lookup.f
PNR_PARAMS_order_mover   := ORDERS=1024
