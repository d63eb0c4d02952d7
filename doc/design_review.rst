Design review
=============

The plan was reviewed before design work began, by reviewers who had only the
requirements and the plan, and again by a second reading of the plan. Each
row below is a case that broke the plan, the fix that the design took, and
the test or run that covers it. Tests named plainly are top-level tests
(``make test TEST=name``); unit tests are named with their testbench.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Every session sends the first 512 bytes of a 1,000-byte order. All
       pages are held by unfinished messages, no op exists and nothing frees
       a page, so the input deadlocks.
     - high
     - 64-byte pages; when the pool is held by unfinished messages the writer
       drops the one with the most bytes, flags its op as overflowed and
       counts it. The specification states the capacity.
     - hold unit test, ``exhaust`` phase (64 unfinished 1,000-byte
       messages); no top-level test yet
   * - A value split A, B, A with a one-beat B segment: the context
       write-back of A lands after its next read, so the converter checks a
       different number than the editor forwards.
     - high
     - Every unit with per-session context forwards the newest in-flight
       write-back over the RAM.
     - ``split_fields``; front unit test, ``split`` phase; converter unit
       test, window tests; hold unit test, ``random``
   * - Two D with one ClOrdID 13 beats apart both pass the duplicate check,
       and two keys in flight claim one free slot.
     - high
     - A window of pending index writes is checked by slot and by key; a key
       that an op in flight inserts counts as present.
     - ``duplicate_in_flight``; pipeline unit test, ``test_back_to_back`` and
       ``test_buckets``
   * - A replace is refused with 434=2 after a fill ended its target, so the
       lookup by 41 finds nothing and the replacement's reservation stays
       forever.
     - high
     - Reports probe 11 and 41 and act on 11 first; 150=5 makes 11 live and
       ends 41; 434=2 ends the pending entry of 11.
     - ``replace_race``; pipeline unit test, ``test_replace_races``
   * - A client Logon stops the session, but the host cannot reach either
       output or set the sequence counters.
     - high
     - Host transmit queue with a renumber bit, sequence counters readable and
       writable per session and direction, sessions stopped after reset.
     - ``session_admin``
   * - Buy 100 lots to the position limit, get filled, buy 100 again: the net
       position grows without bound.
     - high
     - The position check counts the net position with the open quantity of
       the order's side.
     - pipeline unit test, ``test_position``; ``exposure``
   * - 200-byte orders from two sessions: the second waits for the first's
       whole emission, first byte at 35 cycles against 28.
     - high
     - Exchange-out scheduler with one open message per session, quanta of
       one stored line, newly decided messages first.
     - ``throughput`` (the maximum still misses 28, see the known issues)
   * - Client out saturates at about 18% rejects and reject credits stall
       client ops without bound.
     - high
     - The specification states the rate; a client queue without credit is
       skipped at issue, so exchange ops never wait behind it.
     - ``reject_flood``
   * - The converter's value x 10^n plus chunk loop cannot close in 2.56 ns
       with a carry-propagate add.
     - high
     - The running value stays in carry-save form across beats and is
       resolved by one add after the field ends.
     - ``make synth-decimal``; converter unit test, 18-digit values across
       three beats
   * - Single-slot buckets at full order count sit at the cuckoo threshold,
       so the stash fills while entries are free.
     - medium
     - Two-slot buckets in both ways, an eight-entry stash and a two-level
       mover.
     - ``table_full`` (1,024 orders); pipeline unit test, ``test_table_full``
       (1,024 orders); the 8,192 build is not filled by any test yet

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A Pending Replace reports the old LeavesQty against the new ClOrdID,
       so the pending entry's reservation shrinks and a later order passes a
       limit that the replace will break.
     - high
     - 150=E applies LeavesQty to the entry of 41 only; the pending entry
       keeps its full reservation.
     - pipeline unit test, ``test_replace_races``; ``replace_race``
   * - The mover relocates a key after a final fill recorded its slot, and
       the fill's late delete erases another live key.
     - high
     - Every probe records the slots it matched, and the mover never moves a
       key or fills a slot that an op in flight has matched or claimed.
     - pipeline unit test, ``test_buckets`` and ``test_table_full`` (moves
       while ops are in flight); assertion ``a_move_free``
   * - The exchange refuses an order with 35=3 and 45 set to the gate's
       outbound number, which the client and the host cannot map back to the
       order, so its exposure is never released.
     - high
     - Specified (RefSeqNum translation) but not built.
     - ``refseq_translation``, a listed known issue
   * - A gap fill with a live order behind it in the same segment: the order
       reaches the pipeline before the host can write the new expected
       number, and the session cycles through stops while it trades.
     - high
     - A SequenceReset goes to the admin queue and stops the session in the
       pipeline, so later orders are rejected as stopped; in reset mode it
       also sets the expected inbound number from 36.
     - pipeline unit test, ``test_sequence``; ``session_admin``
   * - A client loses client-out messages and asks for a resend, but the host
       never received the gate's own reports and rejects.
     - medium
     - Specified (client-out copy) but not built.
     - none yet, a listed known issue
   * - 64 sessions send 400-byte orders in phase: with four open messages the
       backlog grows and a new order waits hundreds of cycles for a place.
     - high
     - One open message per session, the newest decided message served
       first.
     - hold unit test, ``in_phase``; ``throughput``

Review of later changes
-----------------------

The design departed from the plan in six places: garbled messages make no op,
hold-buffer messages start on their own pages, the pipeline uses two-port
RAMs instead of a reservation table, the scheduler keeps one open message
per session, a SequenceReset acts in the pipeline, and a carried ``8=``
starts a message. These changes were reviewed the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 64 sessions each hold a 700-byte fill unfinished, the pool fills and
       the writer abandons five of them. Those fills never reach exposure,
       and five later client orders are neither forwarded nor rejected.
     - high
     - An abandoned message is sequence-checked from its op. A client
       application message with the expected 34 is rejected for overflow,
       and anything else stops the session with an admin record and leaves
       the expected number, so the host asks for a resend.
     - pipeline unit test, ``test_abandoned``
   * - The host polls POSITION_READ during the target load. Each pipeline
       command holds issue for about 15 cycles and decisions reach 36 and 46
       cycles.
     - medium
     - Pipeline commands issue as ordinary ops in free cycles, with limit
       writes and token settings forwarded.
     - ``throughput_host`` (decisions 21 cycles; its first-byte maximum is a
       listed known issue); pipeline unit test, ``test_host_in_traffic``
   * - Equal 100-byte orders at the target load: a follower waits for its
       predecessor's whole emission, so the first byte reaches 42 cycles
       with no length difference at all.
     - medium
     - None yet.
     - ``throughput_same``, a listed known issue
   * - A resent gap fill (35=4, 34=120, 43=Y, 123=Y, 36=125) while 150 is
       expected moves the expected number back to 125, and the duplicates
       behind it are rejected instead of dropped.
     - medium
     - In gap-fill mode 34 is checked like any other message, so the resent
       gap fill is dropped as PossDup. Reset mode still sets 36 as sent.
     - pipeline unit test, ``test_gap_fill``
   * - The 1,024-byte limit falls on the ``8`` of a following tag-8 field, so
       the valid message after it is discarded.
     - low
     - None yet.
     - none yet, a listed known issue

Review of the decision pipeline without interlocks
--------------------------------------------------

The design note for issue without waiting (stages, forwarding by order index
and tag, the command queue, token forwarding) was reviewed before its RTL.
The note was then changed to the design that was built, which keeps the
index-at-commit scheme and the one-command mailbox.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Kill, stop and release change when a command issues but are read at
       L2, so a D issued three cycles before a release is forwarded from a
       stopped session.
     - high
     - Commands issue as ops, and a kill-bit or release write is not taken
       while a command is busy. Kill bits are sampled at issue and a release
       is delayed behind every op issued before it.
     - pipeline unit test, ``test_kill_in_flight`` and ``test_sequence``;
       ``registers``; the wait of a kill-bit write behind a busy command has
       no test yet
   * - Session state written at L2 in one place and at W in another: two
       messages of one session issued back to back, the second reads the old
       expected number and stops the session.
     - medium
     - Session state is a single-cycle read-modify-write at L2, for traffic
       and ``SESSION_WRITE`` alike.
     - pipeline unit test, ``test_throttle`` (orders of one session on
       consecutive cycles)
   * - Token forwarding without a defined time: at rate 0.5 token a cycle a
       forwarded count of 0.75 throttles an order that the model passes.
     - medium
     - An op's time is its L0 cycle. A forwarded count is refilled by the
       rate for every cycle since and capped at the depth, and the op writes
       its own time.
     - pipeline unit test, ``test_throttle`` (fails with the forwarding
       removed)
   * - A G whose own 1 and 55 differ from the target's is checked and
       reserved on its own account and symbol.
     - high
     - None needed: the index slot holds the target's account, instrument
       and side, and the probe passes them to the instrument read and to
       exposure. Reasons 6 and 7 do not apply to a G.
     - pipeline unit test, ``test_forwarding`` (replace with another
       account and symbol)
   * - A report issued ten cycles after the insert of its order reads the
       table before the insert's write and finds no stage register holding
       it, so it uses a freed entry.
     - high
     - Decided inserts and updates stay in a twelve-cycle event history that
       R2 and R6 read by index, and a report issues at least nine cycles
       after an insert of its key.
     - pipeline unit test, ``test_forwarding`` (report right behind its
       order)
   * - A move and a fill with 151=0 of the moved key in flight together: the
       fill deletes the slot that the move has given to the stash key.
     - high
     - A move decides its window entries when it reads, so later probes find
       the moved key in its new slot, and it never moves a key that an op in
       flight has matched.
     - pipeline unit test, ``test_table_full`` (moves while ops are in
       flight); assertion ``a_move_free``
   * - A G and a report both read the order table in one cycle, and two-key
       probes share one read port of each index RAM.
     - medium
     - A G does not read the order table. Reports keep one cycle apart, and
       the index RAMs have one copy per key.
     - assertion ``a_one_table_read``; pipeline unit test, ``test_random``
   * - A claim of a D that is later rejected holds the last stash entry, and
       the D behind it is refused as table full.
     - medium
     - Not fixed: a place held by an undecided claim counts as taken.
     - none yet, a listed known issue
   * - An abandoned H is rejected without a reject credit.
     - medium
     - Every client op whose MsgType is not 0, 1, 2, 3, 4, 5 or A takes a
       credit, H included.
     - pipeline unit test, ``test_abandoned``
   * - A client op waiting for a credit is passed by a later fill whose
       release its open-notional check then sees.
     - medium
     - Specified: exchange ops pass a client op that waits for a credit.
     - ``reject_flood``
   * - An abandoned reset-mode SequenceReset with a lower 34 and 43=Y, and a
       36 below the expected number.
     - low
     - Specified: an abandoned reset has no effect whatever its 34, and
       reset mode sets 36 even when it is lower.
     - pipeline unit test, ``test_abandoned`` and ``test_gap_fill``
   * - An ``INSTR_WRITE`` waiting for its reciprocals is overtaken by a
       later kill-bit write.
     - low
     - The kill-bit write is not taken while the command is busy.
     - none yet
   * - The budget omits the round-robin loss, so the worst case is three
       cycles of wait and not two.
     - low
     - The budget counts 0 to 3 cycles of wait, 20 to 23 in total.
     - ``throughput`` (21 cycles), ``throughput_xonly`` (20 cycles)
   * - A report's exposure change is known only at its L2, too late for the
       op behind to form its candidates at L1.
     - low
     - Not reachable in the built design: a report's change is complete at
       R6, because the ops on its order ahead of it have decided by then.
     - ``exposure``; ``random_orders``
