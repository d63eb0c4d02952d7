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
     - The mover runs only while no order op is in flight, so no recorded
       slot can be moved under an op.
     - pipeline unit test, ``test_buckets``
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
     - A SequenceReset sets the expected inbound number from 36 in the
       pipeline, goes to the admin queue and stops the session, so later
       orders are rejected as stopped.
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
     - None yet. The op and its numbers are complete when only the stored
       bytes were lost, so reports can still update exposure and orders can
       be rejected; this needs a reject reason and a specification change.
     - none yet, a listed known issue
   * - The host polls POSITION_READ during the target load. Each pipeline
       command holds issue for about 15 cycles and decisions reach 36 and 46
       cycles.
     - medium
     - None yet. Pipeline commands should issue as ordinary ops with
       forwarding.
     - ``throughput_host``, a listed known issue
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
     - None yet. In gap-fill mode 34 should be checked like any other
       message, and a reset should never lower the expected number.
     - none yet, a listed known issue
   * - The 1,024-byte limit falls on the ``8`` of a following tag-8 field, so
       the valid message after it is discarded.
     - low
     - A tag-8 field in the first piece of a beat ends the message before the
       limit does. An ``8`` opening a field as the last byte of a beat at the
       limit waits for the next beat, which either makes it a tag-8 field or
       ends the message with none of its bytes.
     - front unit test, ``limit_eight`` phase (every alignment, segments cut
       after the ``8``, near-miss tags)

Review of the abandoned-message records and the client-out copy
---------------------------------------------------------------

The rules for abandoned messages, the egress design that writes their admin
records and the client-out copy port were reviewed together.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Session 9's 1,000-byte gap message is copied to the admin queue (126
       beats), and the next descriptor is an abandoned message with an admin
       decision. Pairing waits for the copy, so orders of other sessions
       decided meanwhile miss their first-byte budget.
     - high
     - A slot decided for an admin copy or a record is marked and pairing goes
       on. The admin engine takes the oldest marked slot when it is idle. The
       decision queue (64) is deeper than the descriptors that can wait for
       decisions (40).
     - hold unit test, ``admin_hold`` phase (admin port stopped behind a
       1,000-byte copy and a short one, 40 later messages forwarded)
   * - A 900-byte message is abandoned at byte 600 and then fails its
       checksum. It has no op, so it cannot be counted as overflowed, and a
       descriptor without ``garbled`` would wait for a decision that never
       comes.
     - medium
     - The writer sets both flags, the egress discards it as garbled, and the
       specification counts only abandoned messages that are not garbled as
       overflowed.
     - hold unit test, ``exhaust`` and ``random`` phases (garbled and
       overflowed descriptors, page check at every drain)
   * - The candidate tree names session 3 two cycles late. Session 3's
       abandoned message ends and a small M2 starts, its descriptor holds no
       pages, and M2 is abandoned instead of the largest message.
     - medium
     - The writer skips a candidate whose session had a beat in the last two
       cycles. An assertion checks that every victim is within two beats of
       the largest unfinished message.
     - writer assertion ``a_victim_largest`` in every hold unit run; the
       exact window is not driven by a directed test
   * - A testbench cannot predict which message is abandoned, because it
       depends on when the outputs free pages, and ties are not broken by any
       stated rule.
     - medium
     - The specification states the tie-break (lowest session) and that a
       testbench finds the victims from counters 8 and 18, the records and
       the overflow rejects, then checks each outcome.
     - specification only; the top-level test belongs to the testbench
   * - A host writes a long resend to ``s_host`` bound for client out and
       reads ``m_copy`` only afterwards, so both wait for each other. An
       integrator without a copy reader stalls client out.
     - medium
     - The specification says that the host must read ``m_copy``
       independently of ``s_host`` and that an unread copy stalls client out,
       and the reject bound now needs ``m_copy`` ready. No enable bit was
       added.
     - host unit test, ``test_copy_fork`` (a copy never read stalls client out
       after one beat)
   * - The record carries 0 for a 34 that does not convert, but the sequence
       check of such a message is not stated.
     - low
     - The specification states that a 34 that does not convert is a
       sequence gap, which is what the decision pipeline does.
     - specification only
   * - A message starts at a tag-8 field inside an abandoned message, whose
       ``8=`` was never stored.
     - low
     - The writer always writes the constant ``8=`` for a carried start, and
       the architecture says so.
     - hold unit test, ``exhaust`` phase; front unit test,
       ``inner_eight``
