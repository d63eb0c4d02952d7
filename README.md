# Albireo-PTR

Albireo-PTR is an inline pre-trade risk gate for FIX 4.4 order flow, written
in SystemVerilog for a broker's market-access NIC ASIC. It sits between client
strategies and an exchange on one 25 Gb/s TCP port pair and runs on one clock
of 390.625 MHz. Every order is parsed as it streams in, its price and quantity
are converted exactly, and it is checked against per-instrument,
per-account and per-session limits. It then leaves toward the exchange with
34, 9 and 10 rewritten, or the client gets a reject report.

```
                 +---------+   +---------------+   +---------+
  s_client  ---->| framer  |-->| field decoder |-->| decimal |--------------+
                 +---------+   +---------------+   +---------+              |
                                  |         | ops                           v numbers
                                  |         +------------------->+--------+  +--------+
                                  v                              | lookup |->|  risk  |<-- host commands
                         +-------------+  decisions              +--------+  +--------+
                         | hold buffer |<-----------------------------------+    |  |
                         |  + egress   |--> scheduler --> editor --> m_exchange    |  | rejects
                         +-------------+                                           |  v
                                                                                   | +------+
  s_exchange --> framer --> field decoder --> decimal ---------------------------->| | host |--> m_admin
                                  |                                                  |      |<-- s_host
                                  v                  decisions                       |      |<-> s_axil
                         +-------------+<------------------------------------------+ |      |
                         | hold buffer |--> egress --> merger (host) --> editor --+--> m_client
                         +-------------+                                            |
                                                                                    +--> m_copy
```

Each input has its own framer, field decoder, decimal converter and 32 KiB
hold buffer. One decision pipeline (lookup and risk) serves both directions
in completion order. The host unit holds the AXI4-Lite registers and table
mailbox, formats reject reports, merges them into client out, and runs the
admin queue and the host transmit queue. Everything that leaves on client out
is copied, with its final 34, 9 and 10, to the host on ``m_copy``.
A RefSeqNum map, written as messages leave exchange out and read by exchange
refusals as they come in, lets the client-out editor give 45 back in the
client's numbering (`doc/architecture.rst`, RefSeqNum map).

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and
  registers, written to verify from.
- `doc/architecture.rst`: the units, the records between them and their
  timing contracts.
- `doc/design_review.rst`: the faults found in the plan and what covers them.
- `include/alb_ptr_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Features

- Four 64-bit AXI4-Stream traffic ports with 64 interleaved sessions, framing
  at one beat per cycle per input, tags and values split anywhere across
  segments.
- Exact decimal conversion of prices (signed 64-bit at PRICE_SCALE 4 to 9)
  and quantities (unsigned 48-bit at 10^-4), with off-tick and off-lot
  detection of nonzero digits beyond the scale.
- Symbol, Account and ClOrdID lookups in two-way cuckoo tables with two-slot
  buckets, an eight-entry stash and a background mover that runs under
  traffic.
- A decision pipeline in which host commands and mover moves issue as ops in
  free cycles, ClOrdID matches in flight and the token bucket are resolved by
  forwarding, and kill, release and sequence writes take effect in order
  with table commands.
- Every check of the specification in its priority order: stop and kill bits,
  malformed messages, OrdType, unknown symbol, account and target, duplicate
  ClOrdID, tick, lot, maximum quantity, collar, position, open and gross
  notional, table full, throttle and buffer overflow.
- Exposure with forwarding between ops in flight, and execution-report
  handling by 11 and 41, including replaces, pending replaces and cancel
  rejects.
- Exchange out served by deadline, with single-beat cut-ins where a new
  order would otherwise miss its first-byte budget, and the beats that the
  editor adds to 9, 34 and 10 counted exactly from the outbound counters.
- Exactly one outcome for a message that the hold buffer abandons: an
  overflow reject for a client application message, or an admin record.
- Renumbering of 34 with 9 and 10 recomputed on both outputs, reject reports
  (35=8, 35=9, 35=j), admin queue, host transmit queue, a lossless copy of
  client out for the host that the host can switch off between whole
  messages (CONTROL[1]), 64 counters.
- RefSeqNum translation: each session maps its last 16 outbound numbers on
  exchange out back to the client's own 34, an exchange 35=3 or 35=j
  reaches the client with its 45 rewritten, and a refusal of a forwarded D or
  G ends the order entry that it inserted and releases its exposure. A
  per-session epoch, moved on whenever the client's expected 34 goes down,
  keeps a later order that repeats the ClOrdID and 34 apart from the refused
  one.
- A ClOrdID mover that tries every stash entry in turn and reaches a third
  level of relocation. An insert takes its place at its decision, after
  every older op, so table full gives the answer of a model that sees no op
  in flight.
- Ops of both directions issue in completion order. Only a client op that
  waits for a reject credit can be passed.

## Building and testing

```
make lint        # Verilator -Wall and slang, at the default build and both parameter ends
make test        # every unit and top-level test on its fixed seed
make test TEST=split_fields SEED=19
make elab        # synthesis reads the design: no latch, loop, undriven or multiply driven net
make coverage    # line and branch coverage of the RTL and the test plan's cover points
make formal      # proofs at small sizes
make mutants     # deliberate test bugs, each run on a copy against its test
make synth       # synthesis of the default and smallest builds at the slow ASAP7 corner
make synth-hold  # one hold buffer of each direction alone, registers by submodule
make pnr         # layout of each unit at the smallest build, both corners, with equivalence
make pnr-ports   # port timing of each unit, and the port delays of syn/pnr/ports
make gates       # one top-level test on the synthesized smallest build, from X
make exposure-long  # exposure at every drained point of 2 million messages
```

`bash .ci/run` runs what CI runs: lint, test, elab, coverage with the proofs
beside it, and mutants, and prints each step's time. On 8 cores shared
with other simulations, a run of this build took 1,390 s: lint 54 s, test
202 s, elab 1 s, coverage 1,045 s with the proofs beside it, mutants 88 s. Known issues live in `dv/known_issues.list`,
one line per expected failure line (`name | ERE | reason`). The commands of the simulator, synthesis, the router and the
equivalence checker are defined in `tools/`, whose README says which tool runs
each step. The top-level testbench is described in `dv/tb/README.rst`, with
its test plan.

The whole gate is about 820,000 cells even at the smallest build, far past
what one layout run takes, so `make pnr` lays out units alone at the smallest
parameters (8 sessions, 1,024 orders, 256 instruments, PRICE_SCALE 4) from
one configuration and SDC in `syn/pnr/`. Units that are still past 40,000
cells there (the hold buffers, the host unit, lookup and the risk engine) are
laid out by their submodules. The order index, which no parameter brings
under 40,000 cells and which has no submodules but its RAMs, is laid out at
256 orders.

### Port timing of the units

`syn/pnr/constraint.sdc` gives every port of a unit 200 ps of the cycle
outside it (20 ps as the minimum), which holds where the neighbouring unit
has a register right behind the port. Many units hand their neighbour a
value through logic, so `make pnr-ports` synthesizes every unit alone, takes
for each output bit its arrival after the clock edge and for each input bit
the latest path behind it, and follows each output through the RTL to the
units that it reaches. An output bit that arrives later than 200 ps is
timed by the neighbour: the output gets the path behind the input as its output delay,
and the input gets the output's arrival as its input delay. Where the two
paths pass the period together, the period is shared between them in
proportion to their lengths, so that both units must shorten their side.
The delays are written by unit to `syn/pnr/ports/`, and the constraints
source the file of the unit being laid out. Every other port keeps 200 ps.

The figures are those of the netlist as written, before layout buffers
nets of high fan-out, so they run late. Each unit is synthesized against
200 ps at its ports, and synthesis trades time it does not need for area,
so a path behind a port can come out far longer than the block's own
synthesis makes it. The ports timed by the neighbour are these (arrival of
the latest output bit, and the longest path through both units, in ps):

| Driving unit | Outputs | Reading unit | Arrival | Both paths |
|---|---|---|---|---|
| editor | `o_sent_client`, `o_sent_number`, `o_sent_seq_text`, `o_sent_session`, `o_sent_valid` | RefSeqNum map | 554 | 891 |
| field decoder | `o_hold`, `o_ref` | RefSeqNum map | 967 | 1,441 |
| field decoder | `o_hold_valid` | hold writer, RefSeqNum map | 360 | 929 |
| field decoder | `o_num`, `o_num_valid` | decimal | 787 | 3,043 |
| field decoder | `o_op` | issue stage | 1,621 | 1,807 |
| free list | `o_avail_next` | L0 to L2 stages | 1,194 | 2,342 |
| egress | `o_desc_pop` | hold writer | 901 | 1,662 |
| egress | `o_new_deadline`, `o_new_desc`, `o_new_has_follower`, `o_new_line`, `o_new_valid`, `o_wanted` | scheduler | 1,486 | 3,839 |
| page pool | `o_alloc_page` | hold writer | 946 | 1,192 |
| page pool | `o_read_next` | egress, scheduler | 990 | 1,147 |
| scheduler | `o_busy`, `o_freeing`, `o_new_ready` | egress | 2,022 | 2,213 |
| scheduler | `o_link_page` | page pool | 535 | 1,525 |
| hold writer | `o_alloc_count` | page pool | 738 | 1,810 |
| hold writer | `o_desc`, `o_desc_valid` | egress | 761 | 2,082 |
| host admin | `o_not_empty` | host registers | 247 | 500 |
| host admin | `o_ready` | egress | 636 | 1,147 |
| copy port | `s_tready` | editor | 219 | 850 |
| host counters | `o_read_value` | host registers | 950 | 1,177 |
| reject queue | `o_report` | reject report emitter | 338 | 400 |
| reject report emitter | `o_report_take` | reject queue | 410 | 498 |
| host transmit | `o_x` | scheduler | 581 | 2,738 |
| issue stage | `o_cmd` | key table | 270 | 470 |
| issue stage | `o_mover_go` | order index | 1,417 | 1,724 |
| order forwarding | `o_l2_index`, `o_l2_present` | L0 to L2 stages | 1,648 | 2,723 |
| order forwarding | `o_r6_entry`, `o_r6_index`, `o_r6_present` | R6 stage | 1,035 | 3,488 |
| order index | `o_mover_want` | issue stage | 574 | 1,861 |
| order index | `o_place` | order forwarding | 1,342 | 1,367 |
| order index | `o_place_found` | L0 to L2 stages | 1,222 | 2,372 |
| RefSeqNum map | `o_ref` | issue stage | 1,063 | 1,268 |

Five of these pass the period as written, and there the period is shared:
the decoder's `o_num` into the decimal converter, the egress outputs into
the scheduler, the host transmit unit's `o_x` into the scheduler, and the
order forwarding's outputs into the L0 to L2 stages and into the R6 stage.
The longest are the egress outputs into the scheduler (3,839 ps) and the
order forwarding's into the R6 stage (3,488 ps).

An output that leaves a register keeps 200 ps even where the path behind it
in the neighbour is long (the framer's beats into the decoder, 2,396 ps as
written, and the decimal records into the risk numbers, 2,442 ps), because
that path is the neighbour's own.

Ports that meet the logic of the top, the hold buffers, lookup, the risk
engine or the host unit outside every unit keep 200 ps, because that logic
is in no layout. The script does not look inside a unit that is laid out,
so the units that sit inside one get no delays of their own and keep 200 ps
at every port. Their paths through those ports are timed whole by the
layout of the unit that holds them, and that layout signs them off. These
are the exposure unit, the session state and the decision in the L0 to L2
stages, the token refill in the session state, the reciprocal dividers in
the issue stage, the arithmetic units in the risk arithmetic, the order
mover in the order index and the order update in the R6 stage. Laid out
alone, each of them checks the paths that stay inside it. `make pnr-ports`
ends its report with this list, and fails if a unit is neither reached from
the top nor held by another laid-out unit. For example, the exposure unit's
`o_gross_ok` passes through the decision's `o_take_token` into the session
state. Shared pair by pair, the decision's delays on that path came to 70
ps more than the period before its own logic. In the L0 to L2 layout, on
the RTL before the decision's last change, the worst path from the
exposure unit's registers to the session state's had 473.4 ps to spare at
the slow corner.

The R6 stage counts every delay at its ports from the clock at one of its
own registers rather than from the edge at the port, and the L0 to L2
stages do the same. Both have dies sized by their pins, so their clock
trees are long (the R6 stage's about 540 ps at the slow corner). Counted
from the port, a 20 ps minimum input delay needed chains of hold buffers
against the long tree, and the chains sat on the setup paths behind the
same inputs. The registers beyond their ports hang off the block's tree,
which is balanced with the units' own, so the port delays start where
those registers are clocked. The reference leaves a path from port to port
as it was, takes the tree's latency from a path that runs from an input
into a register, and gives it to a path from a register to an output. The
timer reads a port delay that names only one bound as both, so the
reference is taken for the maximum as well as the minimum.

One register stands for all of them only while the skew between them is
small. The R6 stage's tree has 5 ps of skew, and the L0 to L2 stages bound
theirs to 100 ps (`PNR_CLOCK_SKEW_risk_l0_l2` in `syn/pnr/units.mk`),
where it had 265 ps unbounded. Every other unit still counts from the
port, which is the stricter of the two for hold.

The reset is a synchronous input and is timed like one. It must arrive at
the block's `i_rst_n` no later than 200 ps after the rising edge of `i_clk`
(`syn/alb_ptr.sdc`), which holds where it comes from a register of that clock
next to the block. Every unit times its reset from 600 ps after the edge, in
synthesis and in layout (`syn/pnr/constraint.sdc`), which leaves 400 ps for
the reset tree that carries it from the block's pin to the units. That tree
is in no layout, and `make synth` times it with its estimate of the buffers:
its worst path has 222 ps to spare at the default build, into the
exchange-direction editor's record of sent messages, and 165 ps at the
smallest, into the host registers' read data. In the unit layouts (`make pnr-UNIT`) every unit
meets its reset timing from 600 ps at both corners; the R6 and L0 to L2
stages count it from the clock at their reference register, like their
other ports.

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| input tready under the target load (64 sessions, 256-byte segments, link pacing, both directions) | never drops | never dropped | `make test TEST=throughput` |
| decision latency, maximum under the target load, 3,008 orders per direction on two seeds | 24 cycles | 20 client in, 21 exchange in (also at 8 sessions); 20 with exchange traffic only; 20 and 21 with host polling | `make test TEST=throughput`, `TEST=throughput_xonly`, `TEST=throughput_host` |
| decision latency with ClOrdID matches in flight, and under host table writes | 24 cycles | 24 client, 22 exchange (`hash_match_flight`); 20 and 23 (`register_order`) | `make test TEST=hash_match_flight`, `TEST=register_order` |
| decision latency under the target load with 782 exchange refusals that end their orders | 24 cycles | 21 client, 21 exchange, 21 for every refusal | `make test TEST=refusal_load` |
| first forwarded byte, maximum under the target load | 28 cycles | 27 with equal 100-byte orders (3,072 orders, two seeds). With mixed lengths the maximum depends on where the sessions' messages end, and what holds for the load is the specification's bound of the ideal schedule plus 24. The worst of the runs named here is 35 (34 at seed 1, 33 at seed 3, 34 at 8 sessions, 34 and 35 with host polling), and 35 at 8 sessions in the coverage build, whose stimulus differs, missed, known issue 2 | `make test TEST=throughput_same`, `TEST=throughput`, `TEST=throughput_host` |
| first forwarded byte with all sessions completing in phase | 28 cycles or the follower bound | 112 cycles at seed 1 and 67 at seed 2; 519 and 112 orders past their follower bound, missed, known issue 1 | `make test TEST=in_phase` |
| first forwarded byte against the ideal schedule of the specification plus its allowance of 24 cycles, at least 3,000 orders per direction on two seeds | the specification's bound | none in `throughput`, `throughput_host`, `throughput_same`, `in_phase`, `target_start`, `sched_runs`, `sched_cutin`, `sched_host`, `sched_started_ahead` and `host_wait_cap`; orders past it in `sched_ahead_quanta` (known issue 17) | `make test TEST=in_phase`, `TEST=throughput`, `TEST=throughput_host`, `TEST=throughput_same`, `TEST=target_start`, `TEST=sched_runs`, `TEST=sched_cutin`, `TEST=sched_host`, `TEST=sched_started_ahead`, `TEST=sched_ahead_quanta`, `TEST=host_wait_cap` |
| host message on exchange out while its session's orders never drain | stops waiting for its session's orders after 511 cycles of that wait, and starts once its session has nothing open (specification, Host transmit queue) | waited 525 to 537 cycles in 4 runs, and every order it passed met its bound | `make test TEST=host_wait_cap` |
| segments on exchange out and client out | end only at a message end or a switch of session | no segment ends inside a message that goes on, in every top-level test and in `sched_stall` (exchange out stalled 1 to 8 cycles at a time) | `make test` |
| segments that exchange out ends inside a message, away from a cut-in | end where a quantum ends | all 2,679 checked segment ends in 22 runs end on a quantum; 11,223 more were next to a new message's first beat and not checked | `make test TEST=exchange_quanta`, `TEST=throughput`, `TEST=refusal_load`, `TEST=line_rate_burst`, `TEST=target_start`, `TEST=in_phase`, `TEST=sched_stall`, `TEST=sched_runs`, `TEST=sched_host` |
| input tready in a line-rate burst of 64 sessions x 8 segments | never drops | client in never; exchange in 43 cycles at the burst's end, where the output still owes about 1,475 beats (known issue 3) | `make test TEST=line_rate_burst` |
| order table filled with random ClOrdIDs | no table full below 90% of ORDERS | none at 1,024 and 8,192 orders; only the test's two forced stash overflows are refused | `make test TEST=order_occupancy` |
| synthesis at 2,560 ps, slow corner, default build | no negative slack | with the layout buffering that synthesis estimates, met with 21 ps to spare (latest path in the R6 stage, into its R7 record); the reset from the block's pin meets with 222 ps to spare. The netlist as written, with no buffers on its high-fanout nets, misses by 397 ps from the client-direction egress's slots into the scheduler's lead key (known issue 8) | `make synth` |
| synthesis at 2,560 ps, slow corner, smallest build | no negative slack | with the layout buffering that synthesis estimates, met with 10 ps to spare (latest path from the decision at W into the R6 stage's record); the reset meets with 165 ps to spare; the netlist as written misses by 319 ps in a leaf product of a notional multiplier (known issue 8) | `make synth` |
| cells, default build | | 1,097,137 cells (2,161 macros), 196,480 registers, 769,187 um2 | `make synth` |
| cells and registers of one hold buffer, default build, synthesized alone | | client direction 185,111 cells and 35,917 registers, exchange direction 157,010 cells and 32,002 registers. With the reset timed from 600 ps, the netlist as written misses by 154 ps (client, into the scheduler's lead key) and 234 ps (exchange), and with the layout buffering that synthesis estimates both meet 2,560 ps, with 20 ps and 4 ps to spare | `make synth-hold` |
| cells, smallest build | | 925,151 cells (320 macros), 186,838 registers, 241,426 um2 | `make synth` |
| layout of each unit at 390.625 MHz, slow and fast corners | every net routed, no router DRC violation, no negative slack | Every unit of `syn/pnr/units.mk` was laid out on this tree with the port delays measured on it (`make pnr-ports`) and the reset timed from 600 ps (table below). All 39 units route every net with no router violation, meet setup and hold at both corners, and are proven equal to their RTL. Paths that cross a unit through logic alone are timed pair by pair, never whole (known issue 14). The units that another laid-out unit holds are signed off by its layout | `make pnr-UNIT` |
| equivalence of each routed netlist with its RTL | proven | proven for all 39 units; the issue stage with the x values of its RTL taken as don't care (known issue 7) | `make pnr-UNIT` |
| gate-level test of the smallest build, from X | passes, control outputs known after reset | `gap_fill` passes on the netlist (165 checks); every control output known in the 5,981 cycles after reset, tkeep and tuser known on 108 exchange-out, 144 client-out, 144 copy and 124 admin beats, bresp and rresp on 65 write and 595 read responses | `make gates` |
| proofs | all pass | all pass (forwarding, tick check, merger) | `make formal` |
| mutants (deliberate test bugs) | all killed or proved equal, at most two waived | 29 of 30 killed, 1 waived with its reason | `make mutants` |
| line and branch coverage of the RTL | 90% | 97.0% lines, 93.8% branches; every unit at least 94.5% lines and 89.8% branches (hold buffer and editors); 59 of 59 cover points of the test plan | `make coverage` |
| exposure against the model over 2 million messages | equal at every drained point | equal at all 200 drained points of 2,000,000 messages (8 seeds, 101 to 108, all passed), on the decision pipeline of this release | `make exposure-long EXPOSURE_SEEDS=8 SEED=101` |

Cells and registers by unit, from `make synth`:

| Unit | Cells, default | Registers, default | Macros, default | Cells, smallest | Registers, smallest | Macros, smallest |
|---|---|---|---|---|---|---|
| lookup | 299,102 | 42,518 | 1,484 | 260,080 | 45,615 | 166 |
| risk | 285,374 | 60,885 | 542 | 228,335 | 50,004 | 86 |
| hold, client direction | 185,778 | 35,896 | 19 | 132,827 | 28,054 | 11 |
| hold, exchange direction | 157,305 | 32,003 | 20 | 123,599 | 27,345 | 11 |
| host | 55,129 | 11,059 | 16 | 61,872 | 13,252 | 12 |
| decimal (each) | 22,648 to 23,251 | 2,946 | 9 | 31,761 to 31,844 | 7,289 to 7,292 | 0 |
| field decoder (each) | 24,376 to 25,743 | 3,403 to 3,558 | 15 | 23,877 to 25,229 | 3,344 to 3,499 | 15 |
| framer (each) | 1,266 to 1,279 | 260 | 0 | 824 to 826 | 204 | 0 |
| RefSeqNum map | 717 | 717 | 32 | 711 | 711 | 4 |

The risk engine carries the per-tag place record of inserts, and the lookup a second copy of the instrument multipliers (32
register-file macros at the default build, 4,096 flip-flops at the
smallest). The client-direction hold buffer carries the scheduler's exact
count of added beats from per-session edit fields.

Layout by unit at the smallest build, from `make pnr-UNIT` (slack in ps at
the slow and fast corners; every net is routed in each):

| Unit | Cells | Setup slow | Setup fast | Hold slow | Hold fast | Router violations | Equivalence |
|---|---|---|---|---|---|---|---|
| `framer` | 838 | 1579.4 | 1715.8 | 36.7 | 20.9 | 0 | proven |
| `collar_check` | 3,412 | 217.6 | 1414.4 | 62.7 | 29.2 | 0 | proven |
| `token_refill` | 2,409 | 286.2 | 1427.7 | 47.3 | 23.9 | 0 | proven |
| `recip_div` | 845 | 528.1 | 1558.6 | 42.3 | 21.6 | 0 | proven |
| `notional_mul` | 9,892 | 201.7 | 1421.4 | 56.9 | 26 | 0 | proven |
| `mod_check` | 13,805 | 186 | 1403.7 | 47.8 | 18 | 0 | proven |
| `decimal` | 31,964 | 250.4 | 1132 | 63 | 27.1 | 0 | proven |
| `field_decoder` | 23,796 | 41.2 | 369.2 | 74.9 | 34.3 | 0 | proven |
| `refseq_map` | 3,915 | 1040 | 1318.8 | 64.8 | 17.7 | 0 | proven |
| `editor` | 21,657 | 604.2 | 1521.5 | 77.8 | 31.4 | 0 | proven |
| `hold_writer` | 23,172 | 389 | 599.6 | 74.3 | 33.7 | 0 | proven |
| `hold_sched` | 16,531 | 76.2 | 719 | 64.7 | 27.9 | 0 | proven |
| `hold_egress` | 42,364 | 54.6 | 209.4 | 77.6 | 35 | 0 | proven |
| `hold_sched_x` | 8,364 | 521.1 | 855.1 | 62.2 | 25.2 | 0 | proven |
| `hold_egress_x` | 42,378 | 59.8 | 213.9 | 76.5 | 33.4 | 0 | proven |
| `hold_pages` | 26,398 | 956.8 | 1419.7 | 103.6 | 43.4 | 0 | proven |
| `host_regs` | 8,942 | 1457.6 | 1552.7 | 59.9 | 24.9 | 0 | proven |
| `host_reject` | 15,234 | 629.5 | 1554.2 | 53.5 | 27.1 | 0 | proven |
| `host_tx` | 5,946 | 43.2 | 270.3 | 74.3 | 33.7 | 0 | proven |
| `host_admin` | 1,689 | 844.3 | 1205.4 | 78.9 | 18.8 | 0 | proven |
| `host_merger` | 1,718 | 1507.6 | 1651.9 | 52 | 22.8 | 0 | proven |
| `host_report` | 13,353 | 1148.5 | 1643.5 | 66.1 | 25.4 | 0 | proven |
| `host_counters` | 13,679 | 501.7 | 1516.3 | 84.2 | 37.3 | 0 | proven |
| `host_hash` | 3,331 | 1508.5 | 1775 | 50.8 | 25.9 | 0 | proven |
| `host_copy` | 179 | 1559.5 | 1644.1 | 33.9 | 25.8 | 0 | proven |
| `exposure` | 36,440 | 45.6 | 1281.6 | 32.4 | 32 | 0 | proven |
| `free_list` | 627 | 290.2 | 772.7 | 103.8 | 45.7 | 0 | proven |
| `session_state` | 10,170 | 364 | 1418.2 | 58.5 | 22.5 | 0 | proven |
| `risk_l0_l2` | 53,502 | 86.6 | 522.6 | 16.2 | 12.9 | 0 | proven |
| `risk_r6` | 20,327 | 120.2 | 741.6 | 5.4 | 4.8 | 0 | proven |
| `order_update` | 4,338 | 381 | 1281.7 | 40 | 40 | 0 | proven |
| `risk_numbers` | 50,761 | 152.3 | 1353.1 | 81.9 | 34.8 | 0 | proven |
| `risk_arith` | 64,687 | 192.5 | 1336.2 | 50.1 | 20.4 | 0 | proven |
| `issue` | 69,181 | 407.1 | 722.3 | 77.8 | 35.6 | 0 | proven |
| `order_index` | 156,021 | 126.3 | 706.2 | 75.9 | 34.2 | 0 | proven |
| `key_table` | 1,159 | 1233.1 | 1642.7 | 72 | 36.7 | 0 | proven |
| `order_mover` | 34,885 | 391.3 | 1370.1 | 95.6 | 43.7 | 0 | proven |
| `order_forward` | 23,894 | 60.7 | 250.4 | 76.9 | 33.1 | 0 | proven |
| `risk_decide` | 1,261 | 713.4 | 1460.3 | 40 | 40 | 0 | proven |

## Known issues

Each failing test named here runs in every regression and is listed in
`dv/known_issues.list` with the failure lines it is expected to print, so
that it does not fail CI while any other failure does.

1. The first forwarded byte misses its bound when sessions complete in
   phase (`in_phase`). With sessions alternating 400 and 100-byte orders the
   testbench's follower bound T_A + 28 + N_A + C_A + 4 cannot always be met,
   and the scheduler leaves 519 orders past it at seed 1 (worst 69 cycles
   past, first byte up to 112, 626 orders past 28, 622 of them also past 28
   in the ideal schedule of the specification) and 112 at seed 2
   (worst 18 past, first byte up to 67). No order is later than the ideal
   schedule plus its allowance of 24 cycles. The cause is that a message
   that cuts into a run waits for the whole run. Three designs were tried.
   The third, earliest effective deadline at every line without runs, was
   built twice and measured slower (`in_phase` 299 and 290 cycles at seed 1,
   `throughput_same` 33 against 28), so the scheduler keeps its runs. The
   design review records the trial under "Review of the third scheduler
   note".
2. Under the mixed target load the first byte misses the flat 28 by an
   amount that depends on where the sessions' messages end, so the maximum
   of a run holds for that run only. The worst of the runs named here is 35
   cycles: 34 at seed 1, 33 at seed 3 and 34 at 8 sessions (`throughput`),
   and 34 and 35 with host polling (`throughput_host`). The coverage build,
   whose stimulus differs, reaches 35 at 8 sessions. The bound that holds
   for the load is the specification's, max(T + 28, F_ideal + 24), and no
   order in these runs is later than it. Of the 109 orders past 28 at seed 1
   the ideal schedule also leaves 76 past 28, so session order and the other
   sessions force about two in three of them. With equal 100-byte orders (`throughput_same`)
   the 28 is met with 27.
3. Exchange in drops tready for 43 cycles at the end of a line-rate burst of
   64 sessions x 8 segments (`line_rate_burst`), where client out still owes
   about 1,475 beats. This is the output's own bound, stated in the
   specification under Capacity and rates: at the input's last beat even an
   ideal output still owes about 1,500 beats, at least 29 messages against
   the 24 at which the input must hold.
4. When every session ends its long orders in the same round at the target
   load, exchange out falls about 1,400 beats behind even under the ideal
   schedule, and client in drops tready once more than 24 messages wait.
   The specification states this under Latency. A model of that layout
   showed it, and no test runs it at the target load.
5. The decision pipeline still holds a report at issue in rare cases: up to
   2 cycles behind an insert of its key until the insert's duplicate check
   is known, 9 cycles behind an insert that races an end of its key or a
   second insert of it, behind two undecided ops on its entries or an op
   that itself carried two variants, and a 150=5 behind any undecided op on
   its entries. A G waits while its 41 names an insert in flight that was
   issued within 14 cycles of another insert of its key, or of a report or
   host end naming that key by 11 or 41, until that insert decides. A
   replaced report and a report with two variants each take one more issue
   cycle. Ops now issue in completion order across both directions, so a
   report held at issue also holds the ops of the other direction that
   completed after it. Under the target load the decision maximum is 20
   client and 21 exchange; with ClOrdID matches in flight it reaches 24
   (`hash_match_flight`), and 23 on exchange in under host table writes
   (`register_order`).
6. The ideal schedule that bounds the first byte is loose where a started
   message has no follower, because its key is its due cycle plus its
   length: the ideal's own maximum is 106 cycles in `throughput` (the
   design's is 34) and 55 in `throughput_same`. The check of ideal plus 24
   is therefore weaker than the flat 28 there. The ideal takes each order's
   decision cycle from a probe inside the design, so it runs in RTL
   simulation only.
7. Layout covers the units of `syn/pnr/units.mk` one at a time, never the
   whole gate, and equivalence runs per unit with registers matched freely
   rather than one to one. The logic of the top, the hold buffers, lookup,
   the risk engine and the host unit outside their units is in no layout,
   and neither is the editor of exchange out (the editor is laid out for
   client out only). The hold writer has no parameter of its direction, so
   one layout serves both. The order index is laid out at 256 orders, below
   the smallest build, because its claim, window and stash logic does not
   shrink with ORDERS. Its probe outputs leave through about 1.9 ns of
   logic, so its clock tree's skew is bounded to 100 ps; with an unbounded
   tree their launching registers sat at the late end of 293 ps of skew and
   `o_probe_a` missed setup. With the bound it meets every target on this
   tree with no router violation, at a placement density of 0.60. The issue
   stage's equivalence check decides only where the x values of its RTL may
   take any value: its seven-entry record queue can be read past its end
   (never reached, because the count holds the read back).
8. Synthesis of the netlist as written misses 2,560 ps by 397 ps at the
   default build, from the client-direction egress's slots through the
   scheduler's pick into its lead key, and by 319 ps at the smallest, in a
   leaf product of a notional multiplier (`make synth`). Synthesis leaves
   the high-fanout nets of both unbuffered for layout. With the buffering
   that layout adds, the estimate meets both builds, with 21 and 10 ps to
   spare, on paths in the R6 stage at both. The scheduler meets setup laid
   out at 8 sessions (`make pnr-hold_sched`, 76.2 ps). The reset, timed
   from the block's pin, meets with 222 ps to spare. The estimate has
   moved by hundreds of picoseconds with small changes elsewhere, so its
   margin is thin. The L0 to L2 stages, which hold the
   exposure unit, meet setup laid out whole (`make pnr-risk_l0_l2`), and the
   notional multipliers keep their four stages of 16-bit partial products.
9. The editors' 34 counters are still held in registers (2,560 bits per
   editor), because the session of a message's first beat on client out is
   not known a cycle ahead. The other per-session state of the editors is in
   register files.
10. The scheduler counts the editor's added beats exactly from the outbound
    counters' digits, but a host write of a session's outbound counter in
    the four cycles between a message's start and the editor's read of the
    counter makes that message's count wrong by the change in digits. That
    count only times the scheduler's choices, so every byte stays right:
    `out_seq_race` writes the counter under traffic 42 times a run and
    checks every forwarded 34, 9 and 10.
11. Coverage builds unroll loops of up to 8 passes, because Verilator 5.052
    loses non-blocking writes to vector elements made in a loop that it
    keeps rolled, which fails the host unit test (an `initial` driver with a
    `forever` loop). The simulator keeps every write, as the language
    requires, and the host unit test passes on the synthesized host unit (run
    once from a copy of the testbench whose internal probes were moved, not
    kept). The pipeline unit test's time-out had a second cause in the
    testbench, a strobe written by two processes, which now has one writer.
    `tools/sim_cases` keeps a small case of the simulator's fault, and
    `tools/README.rst` gives the setting its reason.
12. A refusal names the entry to end by session, ClOrdID, the client's 34 of
    the inserting D or G and the session's epoch, which counts the lowerings
    of the expected 34 modulo 4,096. A later order that repeats the ClOrdID
    and 34 after exactly a multiple of 4,096 lowerings, while the refused
    order's number is still among the last 16 of its session on exchange
    out, would be ended in its place. The specification states this.
13. The scoreboard's check of decision order across directions counts the
    16 reject credits from the ports only. A client op decided before the
    waiting one is counted from its last input beat, and a rejected one
    until its report's last beat leaves client out, so the count is an upper
    bound (up to 18 in `random_orders`). A pass is accepted when the count
    reaches 16 in some cycle since the exchange op completed. Every pass
    reached it in `random_orders` (1,209 passes over its four runs),
    `refusal_random` (2,413 over two) and `reject_flood` (37), and with 17
    as the limit 203 of the 270 passes of `random_orders` at seed 1 would
    have failed. The pipeline unit test checks every issue against the
    design's own credit count.
14. Every unit meets setup and hold at both corners with the port delays of
    this tree, but each pair of neighbours is timed one unit at a time, so
    a path that crosses a unit through logic alone carries the delays of
    both neighbours and is timed whole in no layout. The longest such paths
    were cut by registers in the RTL: the order forwarding resolves the R6
    entries at R5, with only the op at W bypassed at R6, so the R6 stage
    now meets setup with 120.2 ps to spare, and the egress chooses its offer
    from the busy sessions registered a cycle earlier, so the path from the
    scheduler's `o_busy` ends at a register (54.6 and 59.8 ps to spare, client
    and exchange direction). The R6 stage counts its port delays from the
    clock at one of its registers; counted from the port, hold repair ran
    past its buffer limit on the stage's 12,456 pins and the layout did not
    finish. Its hold slack is 5.4 ps at the slow corner and 4.8 ps at the
    fast one.
15. `target_start` (every session's first order of 100 to 400 bytes, then
    equal 100-byte orders, at the target load) leaves no order past the
    ideal schedule plus 24 on this tree (83 and 61 cycles of first byte at
    64 and 8 sessions, because the first rounds put exchange out far
    behind, in the ideal schedule too), nor in the coverage build, whose
    stimulus differs.
16. Bursts of short messages on both inputs, faster than the target load,
    reach a decision latency of 26 cycles on client in and 30 on exchange in
    (`dup_report_burst`, 27 and 30 in the coverage build). The specification's 24 holds under the target
    load, and no test checks the latency above it.
17. `sched_ahead_quanta`: an order U that has started and whose follower is
    seen waits while up to six short orders of other sessions, without
    followers, each take a quantum at a boundary ahead of its urgent
    buffered line, because the pick order serves the offered new message
    first and only a message with a follower yields. The follower then
    misses the specification's bound with 8 messages waiting: 12 followers
    (worst by 6 cycles) at seed 1 at 64 sessions and 13 (worst by 6) at seed
    2 at 8 sessions. A yield of every new message was designed, reviewed,
    built and measured: it brought this test to 3 and 5 short orders late by
    up to 4 cycles, but a test of the review's case left short orders up to
    49 cycles past the bound behind an older follower's run, because the
    egress offers the oldest message and the scheduler sees no other
    message's deadline. The trial was not kept; the design review records
    it under "A yield for every new message, tried and not kept".
18. A new message with a follower waits while an urgent started message of
    another session is due before its own deadline, but the scheduler sees
    that message only through the line buffered or being read and the
    comparison tree's choice, which is three cycles old. A message that
    became urgent in those cycles, or whose key has just passed the chosen
    one's, is not seen for them. Once the waiting message's deadline has
    passed the urgent message's key, it is picked and may start a run,
    after which its own key can again be earlier than the other's, and the
    hand-over's own follower starts its run whatever other key is open.
    The design review found these cases by reasoning; a change that held
    both back was measured worse (`sched_cutin` at four of five seeds with
    orders up to 32 cycles past the specification's bound) and was not
    kept, and no top-level test now shows either case past the bound. The
    hold unit test's runs of long orders, whose checker does not count the
    messages waiting, leave orders past its ideal bound at five of seeds 1
    to 16 (`make test TEST=hold SEED=n`): 3 at seed 4 and 3 at seed 13 at
    64 sessions, and 2 at seed 7, 3 at seed 12 and 1 at seed 16 at 8
    sessions. The regression runs seed 1, which passes and in the coverage
    build, whose stimulus differs, leaves 1 order at 8 sessions. A trace of
    seeds 4, 7, 12, 13 and 16 with waiting counts added to a copy of the
    unit testbench, on the tree before the host message's wait (whose runs
    print the same lines), found more than 8 messages waiting for every
    late order of seeds 4, 13 and 16, and at most 8 for those of seeds 7
    and 12. At both, session 5's hand-over followers started their runs
    while session 4's urgent message was due first, and a short order of
    session 5 without a follower then took a quantum ahead of it, the case
    of known issue 17.
19. A host message on exchange out waits while a message of its session
    sits in one of the 8 slots of the client direction's hold, decided or
    not, for at most 511 cycles of that wait. A message behind 8 others has
    no slot and is not seen, and neither is an order whose last beat opens a
    new segment of its session and reaches the hold after the host message
    is picked. Such an order waits for the whole host message and can miss
    its bound. After the 511 cycles the host message passes the session's
    orders that still wait, which can then miss theirs, and the orders of a
    stopped session, which wait for reject credits, hold its host messages
    for up to the 511 cycles. The host transmit queue has one head for both
    outputs, so a host message for client out waits behind such a host
    message too. The design review found these by reasoning. `host_wait_cap`
    runs the limit, where every order the host message passed met its
    bound, and no test sets up the other cases.
