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
  order would otherwise miss its first-byte budget.
- Exactly one outcome for a message that the hold buffer abandons: an
  overflow reject for a client application message, or an admin record.
- Renumbering of 34 with 9 and 10 recomputed on both outputs, reject reports
  (35=8, 35=9, 35=j), admin queue, host transmit queue, a lossless copy of
  client out for the host, 64 counters.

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
make pnr         # layout of each unit at the smallest build, both corners, with equivalence
make gates       # one top-level test on the synthesized smallest build, from X
make exposure-long  # exposure at every drained point of 2 million messages
```

`bash .ci/run` runs what CI runs: lint, test, elab, coverage with the proofs
beside it, and mutants, and prints each step's time. On 8 cores a clean run
took 1,092 s: lint 57 s, test 132 s, elab 2 s, coverage 799 s with the proofs
beside it (799 s), mutants 102 s. Known issues live in `dv/known_issues.list`,
one line per expected failure line (`name | ERE | reason`). The commands of the simulator, synthesis, the router and the
equivalence checker are defined in `tools/`, whose README says which tool runs
each step. The top-level testbench is described in `dv/tb/README.rst`, with
its test plan.

The whole gate is about 820,000 cells even at the smallest build, far past
what one layout run takes, so `make pnr` lays out units alone at the smallest
parameters (8 sessions, 1,024 orders, 256 instruments, PRICE_SCALE 4) from
one configuration and SDC in `syn/pnr/`. Units that are still past 40,000
cells there (the hold buffers, the host unit, lookup and the risk engine) are
laid out by their submodules.

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| input tready under the target load (64 sessions, 256-byte segments, link pacing, both directions) | never drops | never dropped | `make test TEST=throughput` |
| decision latency, maximum under the target load, 3,008 orders per direction on two seeds | 24 cycles | 21 client in, 21 exchange in (24 exchange in at 8 sessions); 21 with host polling | `make test TEST=throughput`, `TEST=throughput_host` |
| first forwarded byte, maximum under the target load | 28 cycles | 28 with equal 100-byte orders (3,072 orders, two seeds); 33 to 35 with mixed lengths, every order past 28 following a longer order of its own session within the specification's same-session bound | `make test TEST=throughput_same`, `TEST=throughput` |
| first forwarded byte with all sessions completing in phase | 28 cycles or the same-session bound | up to 166 cycles (known issue 1) | `make test TEST=in_phase` |
| input tready in a line-rate burst of 64 sessions x 8 segments | never drops | client in never; exchange in 42 cycles | `make test TEST=line_rate_burst` |
| synthesis at 2,560 ps, slow corner, default build | no negative slack | netlist as written -840 ps; with the layout buffering that synthesis estimates, missed by 1 ps (known issue 8) | `make synth` |
| synthesis at 2,560 ps, slow corner, smallest build | no negative slack | netlist as written -283 ps; estimate missed by 22 ps, in the risk engine's stage 6 to 7 (known issue 8) | `make synth` |
| cells, default build | | 1,054,984 cells (2,072 macros), 199,798 registers, 740,871 um2 | `make synth` |
| cells, smallest build | | 819,385 cells (300 macros), 165,672 registers, 220,646 um2 | `make synth` |
| layout of each unit at 390.625 MHz, slow and fast corners | every net routed, no router DRC violation, no negative slack | 14 of 18 units clean; 4 units with register-file macros keep router DRC violations (known issue 7); run on the units before this build's pipeline, scheduler and hold-buffer changes, which have not been laid out again | `make pnr` |
| equivalence of each routed netlist with its RTL | proven | proven for the 14 clean units and the field decoder, on the same tree as the layout | `make pnr` |
| gate-level test of the smallest build, from X | passes, control outputs known after reset | `example_order` passes on the netlist (104 checks); every control output known in the 2,747 cycles after reset | `make gates` |
| proofs | all pass | all pass (forwarding, tick check, merger) | `make formal` |
| mutants | all killed or proved equal, at most two waived | 29 of 30 killed, 1 waived with its reason | `make mutants` |
| line and branch coverage of the RTL | 90% | 96.8% lines, 94.9% branches; every unit at least 95.1% lines and 92.4% branches; 51 of 51 cover points of the test plan | `make coverage` |
| exposure against the model over 2 million messages | equal at every drained point | equal at all 204 drained points, 2,000,000 messages split over 6 parallel seeds (101 to 106) | `make exposure-long EXPOSURE_SEEDS=6 SEED=101` |

Cells and registers by unit, from `make synth`:

| Unit | Cells, default | Registers, default | Macros, default | Cells, smallest | Registers, smallest | Macros, smallest |
|---|---|---|---|---|---|---|
| lookup | 268,702 | 37,458 | 1,452 | 218,197 | 36,793 | 166 |
| risk | 255,944 | 54,679 | 542 | 199,636 | 44,483 | 86 |
| hold, client direction | 194,267 | 42,938 | 8 | 117,411 | 25,950 | 4 |
| hold, exchange direction | 190,999 | 42,463 | 8 | 115,598 | 25,537 | 4 |
| host | 52,903 | 10,786 | 16 | 61,531 | 12,979 | 12 |
| decimal (each) | 23,366 | 2,946 | 9 | 31,968 | 7,289 | 0 |
| field decoder (each) | 21,057 | 2,531 | 14 | 20,236 | 2,472 | 14 |
| framer (each) | 1,289 | 260 | 0 | 830 | 204 | 0 |

## Known issues

Each failing test named here runs in every regression and is listed in
`dv/known_issues.list` with the failure lines it is expected to print, so
that it does not fail CI while any other failure does.

1. The first forwarded byte misses 28 cycles when sessions complete in
   phase (`in_phase`): with sessions alternating 400 and 100-byte orders some
   order is late under any schedule (at least 14 cycles past its bound at
   seed 1), but the scheduler makes it 102 cycles past (166 cycles from the
   last input beat), because a cut-in during a run strands its message after
   one beat and the urgency keys ignore the bound counted from the earlier
   message's start.
2. Under the mixed target load the first byte reaches 33 to 35 cycles
   (`throughput`, `throughput_host`). Every such order follows a longer order
   of its own session in the same segment and leaves within the
   specification's same-session bound, but the tests check a flat 28.
3. Exchange in drops tready for 42 cycles in a line-rate burst of 64 sessions
   x 8 segments (`line_rate_burst`): client out is saturated and the backlog
   of decided messages outgrows the egress slots and the descriptor queue.
4. With ClOrdID matches in flight, an exchange report whose 41 names a key
   that a G inserted three cycles earlier is decided in 26 to 27 cycles
   (`hash_match_flight`). Two small interlocks remain at issue: a report waits
   until it is 5 cycles behind a report on the same key (9 behind an insert of
   it), and a G whose 41 names a ClOrdID claimed by two D in flight waits for
   them to decide. While host commands issue under the target load,
   exchange decisions reach 28 cycles in the coverage build's random stream
   (`register_order`).
5. A 150=5 whose 11 and 41 name orders of different accounts releases the
   entry of 41 from the account and instrument of 11 (`hash_match_flight`).
   A G keeps its target's account and instrument, so only an exchange that
   pairs unrelated orders reaches this.
6. Orders are refused as table full from about 80% occupancy of the order
   table (33 of the load orders at ORDERS 8,192, 2 at 1,024), because stash
   entries are not relocated fast enough (`order_occupancy`). A stash entry
   held by the claim of a D that is later rejected can also refuse the next
   D; no test shows that case yet.
7. Layout: units with register-file macros keep router DRC violations at the
   macro pins (field decoder 4, host reject generator 500, free list 867,
   exposure 2,245) after attempts with larger halos, lower utilization, pin
   orientation and untied pins. The lookup unit, the order index, the key
   table, the session state, the order update and the risk engine's glue have
   not been laid out. Equivalence runs per unit, with registers matched
   freely rather than one to one, and not on the whole gate.
8. Synthesis as written misses 2,560 ps by 840 ps at the default build and
   283 ps at the smallest, and the estimate with layout buffering misses it
   by 1 ps and 22 ps (`make synth`). The worst paths are in the rebuilt risk
   engine: the exposure forwarding sum (`l1_addend`, a 133-bit add after an
   unbuffered fan-out of 26) and its stage 6 to 7. The units laid out alone
   meet the clock; the risk engine's exposure stage has not routed clean.
9. RefSeqNum translation is specified but not built (`refseq_translation`).
10. A kill-bit write that waits behind a busy command, and an INSTR_WRITE
    waiting for its reciprocals, have no test yet.
11. The per-session state of the editors is still held in registers rather
    than in register files behind the RAM wrapper, so area is unchanged.
12. The copy port has no enable bit. A host that does not read `m_copy` while
    it writes `s_host` stalls client out.
13. With loop unrolling fully off, Verilator fails the host unit test on a
    header length and the pipeline unit test with a time-out in
    `test_replace_races`, where the simulator passes both. Coverage builds
    unroll up to 8 passes, with which both pass. The cause is not known.
