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
                         | hold buffer |--> egress --> merger (host) --> editor --> m_client
                         +-------------+
```

Each input has its own framer, field decoder, decimal converter and 32 KiB
hold buffer. One decision pipeline (lookup and risk) serves both directions
in completion order. The host unit holds the AXI4-Lite registers and table
mailbox, formats reject reports, merges them into client out, and runs the
admin queue and the host transmit queue.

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
  buckets, an eight-entry stash and a background mover.
- Every check of the specification in its priority order: stop and kill bits,
  malformed messages, OrdType, unknown symbol, account and target, duplicate
  ClOrdID, tick, lot, maximum quantity, collar, position, open and gross
  notional, table full and throttle.
- Exposure with forwarding between ops in flight, and execution-report
  handling by 11 and 41, including replaces, pending replaces and cancel
  rejects.
- Renumbering of 34 with 9 and 10 recomputed on both outputs, reject reports
  (35=8, 35=9, 35=j), admin queue, host transmit queue, 64 counters.

## Building and testing

```
make lint        # Verilator -Wall and slang, at the default build and both parameter ends
make test        # every unit and top-level test on its fixed seed
make test TEST=split_fields SEED=19
make elab        # synthesis reads the design: no latch, loop, undriven or multiply driven net
make coverage    # line and branch coverage and cover points; outside CI, see the known issues
make formal      # proofs at small sizes
make mutants     # deliberate test bugs, each run on a copy against its test
make synth       # synthesis of the default and smallest builds at the slow ASAP7 corner
make exposure-long  # exposure at every drained point of 2 million messages (hours)
```

`bash .ci/run` runs what CI runs: lint, test, elab, formal and mutants. The simulator and synthesis commands are
defined in `tools/tools.mk`. The top-level testbench is described in
`dv/tb/README.rst`, with its test plan.

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| input tready under the target load (64 sessions, 256-byte segments, link pacing, both directions) | never drops | never dropped | `make test TEST=throughput` |
| decision latency, maximum under the target load | 24 cycles | 21 client in, 27 exchange in | `make test TEST=throughput` |
| first forwarded byte, maximum under the target load | 28 cycles | 40 (34 at 8 sessions) | `make test TEST=throughput` |
| input tready in a line-rate burst of 64 sessions x 8 segments | never drops | client in never; exchange in 316 cycles | `make test TEST=line_rate_burst` |
| synthesis at 2,560 ps, slow corner, default build | no negative slack | netlist as written -487 ps; with the layout buffering that synthesis estimates, met by 14 ps | `make synth` |
| synthesis at 2,560 ps, slow corner, smallest build | no negative slack | netlist as written -485 ps; estimate missed by 93 ps (tick check) | `make synth` |
| cells and area, default build | | 951,389 cells, 184,280 registers, 725,938 um2 with macros | `make synth` |
| proofs | all pass | all pass (forwarding, tick check, merger), unbounded | `make formal` |
| mutants | all killed or proved equal, at most two waived | 28 of 30 killed, 2 waived | `make mutants` |
| line and branch coverage of the RTL | 90% | 94.7% lines, 93.0% branches over the top-level tests on an earlier tree; no clean run yet | `make coverage` |

## Known issues

Each failing test named here runs in every regression and is listed in
`dv/known_issues.list`, so that it does not fail CI.

1. Decision latency under the target load reaches 27 cycles on exchange in
   against 24 (`throughput`, `throughput_xonly`). Reports wait at issue for an
   earlier op of their session with a matching ClOrdID hash.
2. The first forwarded byte reaches 40 cycles against 28 after two attempts
   (`throughput`), and 42 with equal 100-byte orders (`throughput_same`). A
   message waits for the whole emission of the earlier message of its
   session, with quanta of other sessions cut into it.
3. Exchange in drops tready for 316 cycles in a line-rate burst
   (`line_rate_burst`); client in holds.
4. Host pipeline commands (ACCOUNT_*, POSITION_READ, SESSION_*, ORDER_*,
   GROSS_CLEAR) hold issue for about 15 cycles. Polling them under load
   raises the decision latency to 36 and 46 cycles (`throughput_host`).
5. RefSeqNum translation and the client-out copy stream are specified but not
   built (`refseq_translation`).
6. A message that the hold buffer abandons gets no outcome: a client order is
   neither forwarded nor rejected, and an execution report's fill does not
   reach exposure, although its op and numbers are complete. The top-level
   model does not follow hold-buffer overflow yet.
7. A SequenceReset in gap-fill mode is not sequence-checked, so a resent gap
   fill can move the expected inbound number backwards.
8. When the 1,024-byte limit falls on the `8` of a following tag-8 field, the
   valid message after it is discarded.
9. Synthesis slack as written is negative on high-fanout nets (the init-sweep
   data into the order-table macros, -487 ps) and in the risk multipliers,
   and the smallest build misses the clock by 93 ps in the tick check even
   with estimated layout buffering. Layout has not been run (there is no
   `make pnr` yet), nor equivalence checking of a netlist.
10. Coverage is not in CI: the Verilator build of the top-level testbench
    takes about 20 minutes, and the front-end unit testbench runs out of
    memory when built with coverage. Six cover points of the test plan were
    not met in the last run, among them reasons 5 and 16 in
    `random_orders`.
11. The exposure run over 2 million messages (`make exposure-long`) has not
    been run; the longest runs so far are 4,000 messages on four seeds.
12. The background mover runs only while no order op is in flight, at most
    once every 256 cycles, and holds issue for 5 cycles when it runs.
13. No test makes two live window entries name one index slot, so a fault in
    the window's newest flags would go unseen (waived mutant M26).
14. A flush waits in the decimal converter for an input cycle without a beat.
15. The order table of the 8,192-entry build is filled only by `table_full`;
    no test fills the stash.
