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
       messages); ``pool_exhaustion``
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
       one stored line, served by deadline (see the review of the deadline
       scheduler below).
     - ``throughput`` (first byte above 28 only where an order follows a
       longer one of its session, within the same-session bound; see the
       known issues); hold unit test, ``load_21`` phase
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
     - Two-slot buckets in both ways, an eight-entry stash and a mover of
       three levels that tries the stash entries in turn.
     - ``table_full`` (1,024 orders); pipeline unit test, ``test_table_full``
       (1,024 orders); ``order_occupancy`` (1,024 and 8,192 orders, no order
       refused below 90% occupancy)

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
     - The RefSeqNum map translates the exchange's reference back to the
       client's number (specification, RefSeqNum translation).
     - ``refseq_translation``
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
     - Every client-out message is copied with its final 34, 9 and 10 to the
       host on ``m_copy``, and client out waits for that port.
     - ``copy_stream``; host unit test, ``test_copy_fork``; the resend by the
       host is a planned test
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
     - ``pool_exhaustion``; pipeline unit test, ``test_abandoned``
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
     - Exchange out by deadline: a message whose follower has ended runs to
       its end, and new messages cut in with single beats.
     - ``throughput_same`` (first byte 28 cycles over 3,072 orders on two
       seeds); hold unit test, ``pairs`` phase
   * - A resent gap fill (35=4, 34=120, 43=Y, 123=Y, 36=125) while 150 is
       expected moves the expected number back to 125, and the duplicates
       behind it are rejected instead of dropped.
     - medium
     - In gap-fill mode 34 is checked like any other message, so the resent
       gap fill is dropped as PossDup. Reset mode still sets 36 as sent.
     - ``gap_fill``; pipeline unit test, ``test_gap_fill``
   * - The 1,024-byte limit falls on the ``8`` of a following tag-8 field, so
       the valid message after it is discarded.
     - low
     - A tag-8 field in the first piece of a beat ends the message before the
       limit does. An ``8`` opening a field as the last byte of a beat at the
       limit waits for the next beat, which either makes it a tag-8 field or
       ends the message with none of its bytes.
     - front unit test, ``limit_eight`` phase (every alignment, segments cut
       after the ``8``, near-miss tags)

Review of the revised plan
--------------------------

The plan was revised after the first build (ops that never wait at issue,
exchange out by deadline, outcomes of abandoned messages, session recovery),
and the revision was reviewed the same way before its RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At high occupancy the mover issues in most free cycles. If its moves
       held index RAM cycles ahead of them, a client D ready now would find
       no free read cycle for about 14 cycles and decide at about 31.
     - high
     - Moves issue only in cycles with no traffic op ready, every op writes
       the index and state RAMs at one fixed stage, and the 1R1W index RAMs
       keep reads and writes apart.
     - ``order_occupancy`` (decision latency 21 at 90% occupancy with the
       stash filled, at 1,024 and 8,192 orders)
   * - Session A's segment completes two 100-byte messages 12 beats apart.
       The first gets its first quantum, an older 400-byte message of another
       session takes the spare cycles, and the second is decided at about 31
       and leaves at 42 to 46.
     - high
     - Every descriptor carries its deadline from the message's end, a
       started message with a follower takes the follower's deadline less its
       remaining beats and runs to its end, and a new message cuts in at a
       beat boundary when waiting would miss its deadline.
     - ``throughput_same`` (first byte 28 over 3,072 orders on two seeds);
       hold unit test, ``pairs`` phase; ``in_phase``, a listed known issue
   * - Order indices taken at issue leak on outcomes that are not rejects,
       so a replay of 1,024 duplicates empties the free list at the smallest
       build, and an off-tick D that takes the last index makes the valid D
       behind it table full.
     - high
     - An order index is taken only when an insert commits, so no op in
       flight holds one and nothing leaks, and table full counts committed
       entries against ORDERS.
     - ``dup_replay``; ``table_full`` (off-tick D just ahead of the last
       valid D)
   * - A client replays accepted order X with 43=Y. Dropped as a duplicate
       when stored, it would get an overflow 35=8 if abandoned, and an
       abandoned SequenceReset would get 35=j and never move the number.
     - high
     - The sequence check, the PossDup drop and session-level routing come
       first, only a client application message gets an overflow reject, and
       every other abandoned message leaves an admin record and stops the
       session without advancing its number.
     - ``pool_exhaustion``; pipeline unit test, ``test_abandoned``; hold unit
       test, ``exhaust`` phase
   * - The host sets account 7's kill bit, lowers its open limit by command
       and clears the kill bit three cycles later. Traffic keeps issue busy,
       and a D issues between the clear and the limit against the old limit.
     - medium
     - Commands issue in order as ops, and a kill-bit or release write is not
       taken while a command is busy, so it takes effect only after the
       command has issued.
     - ``register_order``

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
     - An insert that finds every place held by claims in flight shares one
       and waits on its newest claim by tag; the risk unit decides at L2
       whether that claim left the place free. No op waits at issue.
     - pipeline unit test with ``-GSTASH_TESTS=1``, ``test_held_claim`` (a
       rejected claim, two in a row, an accepted one, a host insert);
       ``rejected_claim``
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
     - ``kill_busy``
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

Review of the deadline scheduler
--------------------------------

The exchange-out scheduler by deadline was reviewed as a design note before
its RTL, by a reviewer who had the requirements, the plan and the note.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Session 1's first quantum grows because its 34 goes from 99 to 100,
       and an order of session 2 decided at 21 with three beats of that
       quantum left waits for it. The editor holds the scheduler for the extra
       beat, and the order reaches exchange out at 29.
     - high
     - Waiting counts the beats that the editor may still add, two for a
       first line whose 34 can gain nine digits, and the order cuts in when
       that would miss its deadline.
     - hold unit test, ``pairs`` phase, where every order has a one-digit 34
       against a two-digit outbound counter, so every first quantum grows
       (first-byte bound per order), and ``grown`` phase, where a one-digit
       34 meets a ten-digit counter
   * - An order decided at 23 is offered while the third beat of another
       session's quantum leaves. With "at least two beats remain" it may not
       cut in, and reaches exchange out at 29.
     - medium
     - A cut-in may take the place of the quantum's last beat, which then
       leaves as a one-beat segment. The budget gives the measured decision
       range (18 to 21) and the cut-in holds the target up to 23.
     - hold unit test, ``load`` and ``load_21`` phases; ``exchange_quanta``
       shows the one-beat segments
   * - The egress offers the follower of a still-open message, which can
       never be taken, and an order of another session waits behind it for
       about 60 cycles.
     - high
     - The egress offers only messages of sessions with nothing open, the
       oldest first, as built already.
     - assertion ``a_new_not_busy``; hold unit test, every phase
   * - A renumbered heartbeat from the host on session 7 while session 7's
       order is open: quanta of the two messages alternate on one session and
       garble both at the exchange.
     - high
     - A host message starts only on a session with nothing open, and no
       message is offered on a session with a host message open, as built
       already.
     - assertion ``a_host_session_free``; hold unit test, ``random`` phase
       with host messages
   * - Every session's segment ends a 400-byte order and a 100-byte order.
       Two urgent 400-byte orders alternate by quanta because a served
       message's key rises, and the 100-byte order leaves 5 cycles past
       S + N + 4.
     - high
     - A run: an urgent message, once picked, goes on to its end and only
       cut-ins break it. A cut-in that starts a run puts the cut quantum aside
       until the run ends. A new message's deadline takes its follower into
       account. The specification states the bound from the earlier
       message's last beat (E + 5), which is S + N + C + 4 for a message
       that ran without a break. A message that started before its follower
       ended can have been interleaved by then, so only the first form holds
       for it.
     - hold unit test, ``pairs`` phase (100, 100 and 312-byte orders in
       phase on 64 sessions) and ``load_21`` phase, E + 5 per order;
       ``throughput_same``
   * - The most urgent message takes its last quantum while the tree still
       names it for three cycles, so the buffer stays empty and exchange out
       idles up to 3 cycles at the end of every urgent message.
     - medium
     - A message whose last line has been taken no longer counts for the
       read, the read goes in the cycle the line is taken, and a message just
       opened can be read a cycle before its context is written.
     - hold unit test, first-byte bounds; ``throughput_same`` first-byte
       maximum
   * - Exchange out is held not ready for more than 512 cycles, and late
       deadlines wrap and look early, so the oldest messages go last for up
       to about 1,024 cycles.
     - low
     - None. The order is blurred for a while and nothing is lost.
     - hold unit test, ``stall`` phase (outputs held 8,000 cycles, every
       message delivered)

Review of the second scheduler note
-----------------------------------

A second note proposed due cycles for every open message (first beat plus
beats, or the follower's deadline when later), earliest due first, a run for
every started message, and a cut-in that takes over a run when it is due
first. It was reviewed against the requirements and the specification. In
the cases below, layout L is session 1's segment ending a 400-byte order A at
cycle 17 and its 100-byte follower B at 30, and session 2's segment ending a
100-byte order X at 54 and its follower Y at 66, with decisions at 24 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Layout L: A and X need 63 beats from cycle 45, so B or Y is late
       under any schedule, and the bound from A's start rewards holding A
       back.
     - high
     - The follower's bound counted from the earlier message's own target,
       T_A + 28 + N_A + C_A + 4, was later replaced in the specification by
       the ideal schedule plus 24, which layout L meets.
     - ``in_phase`` (bound per order, listed as a known issue)
   * - A follower behind a 400-byte order cannot meet the requirement's 28
       cycles whatever the design does.
     - medium
     - 28 stays the target, so followers past 28 count as misses, and the
       specification's bound is max(T + 28, F_ideal + 24).
     - ``throughput``, ``throughput_host`` (flat 28, listed)
   * - Earliest due first, rules 3 to 6 and the worked cases of the note.
     - medium
     - Not built. The rules were tried in simulation one by one and
       together, and each made ``in_phase`` worse (below), so the built
       scheduler keeps runs for messages with a known follower only.
     - ``in_phase``, ``throughput_same``
   * - A message whose follower has not ended is treated as protected.
     - medium
     - Not built, as above. The testbench applies the run bound only when
       the follower ended before its predecessor's first beat.
     - scoreboard bound per order
   * - A follower starts ahead of its predecessor's remainder.
     - high
     - Already excluded: the egress offers only messages of sessions with
       nothing open.
     - assertion ``a_new_not_busy``
   * - A decision at T+24 must be picked in its own cycle, which a deep tree
       cannot do.
     - medium
     - The built design takes the offer from the egress registers beside
       the tree, and a cut-in leaves in the offer's cycle. The tree stays
       registered after its third level.
     - hold unit test, ``load_21`` phase; synthesis timing
   * - A 10-digit outbound 34 against a one-digit 34 adds two beats to a
       first quantum, and a 34 with leading zeros shrinks a message.
     - medium
     - Not fixed. The scheduler counts one grown beat, so a message decided
       at 21 behind such a quantum can be a cycle late. Shrinkage only makes
       the stored count an overestimate, which is the safe side.
     - none (needs an outbound counter above 10^9)
   * - The follower register must hold the next message, not the latest.
     - medium
     - Already so: it holds the session's oldest waiting slot.
     - hold unit test, ``pairs`` phase
   * - Only the head of the waiting messages is tested for lateness.
     - medium
     - Rejected. The offer is taken at the next quantum boundary or cuts
       in, so a message waits at most a quantum for each one offered ahead
       of it, and a follower of a busy session is never offered.
     - ``throughput_same`` (first byte 28)
   * - Bounds under backpressure, modular dues after long stalls, and late
       messages that cut in for nothing.
     - low
     - The bounds hold with every output ready. A message already past its
       effective deadline no longer cuts in. Wrapped dues stay as in the
       first review.
     - ``in_phase``; hold unit test, ``stall`` phase
   * - The testbench's bound omits C and counts from the earlier message's
       start.
     - low
     - The scoreboard uses T_A + 28 + N_A + C_A + 4 with N_A and C_A as seen
       on exchange out, and E + 5 when the follower ended after A started.
     - ``in_phase``

The rules of the note were run against the built scheduler on ``in_phase``
(seeds 1 and 2, bound per order as now specified) and ``throughput_same``.
The built scheduler without the late cut-in gave 95 and 31 cycles past the
bound. Due-cycle keys with earliest due first gave 118 and 68, and broke
``throughput_same`` (30). The same keys with the old pick order gave 97 and
70. A cut-in for every message of the session streaming in gave 118 and 70.
Stopping late messages from cutting in gave 91 and 31 and was kept. On top
of that, keys by the earlier message's own target with a cut-in that takes
over a run due later gave 91 and 32 with fewer late orders (494 and 144
against 505 and 182), and marking only messages whose follower ended before
they started as urgent gave 91 and 31 but held other messages back for up to
2,077 cycles in ``line_rate_burst``. Neither was kept.

Review of the RefSeqNum translation
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A found refusal waits at client out while more than a thousand later
       exchange messages are dropped or diverted. Its lookup result, kept by
       op number, is overwritten, and a D's order index kept the same way
       would end another order.
     - high
     - Nothing is kept by op number. The client's 34 rides in the marks of
       the client message to exchange out, and the lookup result goes into
       the marks of the refusal, whose message end is held back one cycle
       for it. The order index is not carried yet (the end of entry is not
       built), and must ride in the decision and the marks the same way.
     - refseq unit test (every message end carries its own lookup);
       ``refseq_translation``
   * - A stale result is read for a message that was never looked up, or a
       35=8 that carries a 45 picks up a refusal's result.
     - high
     - The result table is gone. A message end carries the result of its
       own op, found only for a refusal whose 45 was found, and every other
       message end carries found clear.
     - front unit test (every op's number and 45 fields against the model);
       refseq unit test (message ends with and without ops, and counter
       28); ``session_admin`` (counter 28 for refusals that are not found)
   * - A 45 placed before 34 is never translated.
     - medium
     - EDIT_SEQ and EDIT_REF take the first and second of 34 and 45 in the
       message, and the editor swaps the digits when 45 comes first.
     - editor unit test, ``-GOUT=1`` (translated 45 before and after 34)
   * - The lookup point, the op's issue, is not a port event, and a write of
       the same slot in the same cycle depends on the RAM.
     - medium
     - The map is written when the message's first beat is accepted on
       exchange out, and read a fixed four cycles after the refusal's last
       beat. The specification now states that a refusal accepted at cycle
       T sees exactly the messages accepted on exchange out up to T + 2. The
       RAM wrapper returns the old word on a read of the word being written,
       which the figure includes.
     - editor unit test (each map write in the cycle the message's first
       beat leaves); refseq unit test (each lookup sees exactly the numbers
       reported two cycles before it or earlier). The four cycles from
       exchange in to the lookup were read once from a simulation of
       ``refseq_translation``, and no top-level test checks the T + 2 rule.
   * - A per-index tag that wraps, or a tag made of session and 34, lets a
       refusal end a later order on the same index.
     - medium
     - There is no tag. The map keeps the ClOrdID of a forwarded D or G,
       and the refusal checks the found entry's origin (the client's 34 of
       the D or G that inserted it). The specification states the one
       exception, a later order that repeats ClOrdID and 34 after the
       client's 34 was lowered or wrapped.
     - pipeline unit test ``-GREFUSAL_TESTS=1`` (other origin, reused
       index); ``refusal_end``, ``refusal_reuse``
   * - A refusal has no key to remove the index entry of the order it ends.
     - medium
     - The ClOrdID rides in the edit marks to the map, and the refusal
       issues as a 150=8 report on it, so the index entry is probed and
       removed like any report's, with the forwarding of ops in flight.
     - pipeline unit test ``-GREFUSAL_TESTS=1`` (a D with the refused
       ClOrdID right behind the refusal); ``refusal_end`` (the client
       resubmits the refused ClOrdID 1 to 8 cycles after the refusal)
   * - A refusal that is diverted as a gap, dropped as PossDup or abandoned
       would still end its entry.
     - medium
     - Counter 28 counts a refusal only as it is forwarded, and the
       specification now says that such a refusal has no effect. The end of
       entry is gated the same way, by the sequence check, the PossDup drop
       and the abandonment.
     - ``session_admin``; ``refusal_end`` (gap, replay and PossDup
       refusals); pipeline unit test ``-GREFUSAL_TESTS=1``
   * - 34 and a translated 45 in one beat both change the length.
     - low
     - The packer takes one pass per rewritten field in a beat, so such a
       beat costs one more cycle on client out.
     - editor unit test, ``-GOUT=1``

Review of the end of a refused entry
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With one order entry free, D 11=Q1 34=500 is forwarded and ended by
       a 150=8, a new D 11=Q1 34=600 takes the same entry and completes a
       cycle before the exchange refuses the first Q1. The refusal compares
       against the ended entry's origin, still in the RAM, and ends the new
       Q1.
     - high
     - The origin (the client's 34 of the inserting D or G) is part of the
       entry and travels with every decided forwarding path, so the refusal
       compares against the new Q1's own 34.
     - pipeline unit test ``-GREFUSAL_TESTS=1`` (reused index);
       ``refusal_reuse``
   * - A 35=8 that carries a 45 naming a forwarded D would be taken for a
       refusal and end that D instead of applying its fill.
     - medium
     - Only an exchange 35=3 or 35=j whose first 45 is a valid number is
       looked up and waits for a record. Issue asserts this.
     - front unit test (ref_wait only on refusals); ``refusal_end``
   * - A refusal that waits at issue for its record delays the client op
       that completed right after it, and neither decision is shown within
       24 cycles.
     - medium
     - The map is read a cycle earlier, with a bypass of a write in the same
       cycle, so the record is valid when the op can first be at the head of
       its queue. The record queue's head is a register for timing, so a
       refusal still waits one cycle, and a refusal that waited goes ahead
       of a client op that completed after it. The decision maxima stay at
       21 cycles with refusals under the target load.
     - ``refusal_end`` (a D one cycle behind the refusal at every alignment
       of both last beats, with decision cycles), ``refusal_reuse``,
       ``refusal_load``
   * - The same session, ClOrdID and 34 recur after the host lowers the
       client's expected 34 with SESSION_WRITE, not only after a
       SequenceReset, and the refusal then ends the later order.
     - high
     - Each session keeps an epoch that goes up whenever its expected
       client 34 goes down, a wrap included. The entry, the decision, the
       edit marks, the map entry and the record carry it, and the refusal
       compares it with the 34. The specification keeps only the alias of
       an epoch 4,096 lowerings on, while the refused order's number is
       still in the map.
     - pipeline unit test ``-GREFUSAL_TESTS=1``,
       ``test_refusal_after_lowering`` (SequenceReset, SESSION_WRITE and
       wrap); ``refusal_end``; ``refusal_epoch``
   * - An insert of the refused ClOrdID that is still undecided at the
       refusal's R6 has no epoch in its stage record yet, because the epoch
       is read in L2. Variant A of the refusal would compare against it.
     - medium
     - The named D or G decided before it left on exchange out, so a key
       that the refusal's probe finds only as a claim in flight belongs to
       a later order. R6 takes the key as absent for the refusal.
     - pipeline unit test ``-GREFUSAL_TESTS=1``, ``test_refusal_races`` (a
       refusal naming a D still in flight) and ``test_refusal_random``
   * - The cost of the change is not added up.
     - low
     - The architecture gives the map, marks and order-table growth.
     - not a test

Review of the mover and the table-full rule
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Stash entries K and K' both need level 3. The far key that K's step
       moves out of bucket X is moved back by K''s step, and the two entries
       stay in the stash while the mover runs in every free cycle.
     - medium
     - After a level-3 step the same stash entry is tried next, at once, so
       its level 2 takes the slot that was cleared before any other entry's
       step runs.
     - pipeline unit test with ``-GSTASH_TESTS=1``, ``test_far_move`` (the
       stash key is relocated right after its far key moves);
       ``order_occupancy``
   * - Six stash entries are used, D1 claims entry 6 and D2 entry 7, and D3
       with full buckets waits on D2. D1 is rejected and D2 accepted, so D3
       is refused although entry 6 is free at its decision.
     - medium
     - An insert's place is chosen at L2 from a per-tag record of its free
       slots and stash entries, which every older delete and commit
       updates, so it sees every place held or freed ahead of it.
     - ``table_full_race``; pipeline unit test, table-full races
   * - ORDERS-1 entries are open, D1 takes the last order entry and is
       rejected, and D2 behind it is refused. Or a report that ends an order
       issues one cycle before a D whose buckets and stash are full.
     - medium
     - The first case is already right: order entries are taken at W and
       free entries are counted from decided ops at L2. For the second,
       deletes go to the places resolved at L2 and the per-tag record of
       free places counts them, so the slot that the end frees is the
       insert's.
     - ``dup_replay`` and ``table_full`` for order entries;
       ``table_full_race`` for the second case
   * - A G or an ORDER_INSERT claims the last stash entry and is rejected,
       and the insert behind it is refused.
     - low
     - The wait applies to every claim, D, G and ORDER_INSERT alike, and the
       risk unit writes the outcome bit for each of them.
     - pipeline unit test with ``-GSTASH_TESTS=1``, ``test_held_claim`` (a host
       insert and a G behind a rejected claim)
   * - The only room for a stash entry is a slot claimed by a D in flight.
       The search is marked stuck, the D is rejected, and with no delete the
       entry stays in the stash.
     - low
     - A search that saw any free slot, claimed or not, is tried again after
       16 cycles and never marked. A delete, a dropped claim and a far move
       each clear the marks.
     - pipeline unit test with ``-GSTASH_TESTS=1``, ``test_far_move`` (a delete
       clears the mark); ``order_occupancy``
   * - The specification stated table full twice, once as a full stash and
       once as no free index slot, and did not say what counter 25 counts.
     - low
     - One rule in the hash-table section, counted from ops issued before
       the insert, with the guarantee for random keys. Counter 25 counts
       stash entries relocated into the table.
     - ``order_occupancy``, ``rejected_claim``

Review of report variants
-------------------------

The second pass at the issue waits of the decision pipeline (the price of an
insert in flight taken by tag at R2, reports with two variants, the slot
behind a replaced report) was reviewed from its design note, with the
requirements and the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - G 11=K 41=J is refused, and 150=5 11=K 41=J issues five cycles later.
       At R2 the report takes the G's price by tag, so J's reservation would
       be set at the G's price when K turns out absent.
     - high
     - None needed. The leaves notional is worked out for both named
       entries at R2, and the tag price replaces only that of the key the
       insert claims. J's leaves notional keeps J's own price.
     - pipe unit test, ``test_replaced_accounts`` (11 refused in flight, 41
       live) and ``test_report_variants`` (fills naming a refused D and a
       live 41)
   * - D 11=K on a multiplier-50 instrument is refused, and a fill 11=K
       41=J follows, J on a multiplier-20 instrument. The report acts on J
       with the multiplier of K's instrument.
     - high
     - The lookup keeps a copy of the multipliers and reads the one of the
       41's instrument at I+3. The 41's leaves notional takes it, a fourth
       multiplier works out the fill at it, and R6 picks the fill notional
       of the entry the report acts on.
     - pipe unit test, ``test_fallback_multiplier``; ``fill_fallback``
   * - A G and a report on its 11 complete together. The report waits five
       cycles for the G to decide, and nine behind a D that resends a live
       ClOrdID, so decisions reach 25 to 30 cycles.
     - medium
     - A report behind one undecided op on its entries issues at once with
       two variants. It waits only until the insert's probe has reported
       whether its key was live or claimed (two cycles). An insert that found
       its key live with no report or host end on it among the 14 ops before
       it is refused for certain and is ignored. Nine cycles remain behind an
       insert that races an end of its key or another insert of it.
     - pipe unit test, ``test_report_variants`` (reports behind accepted and
       refused inserts, D resends of a live ClOrdID with and without a
       cancel ahead); ``hash_match_flight`` (decision maximum 24 client, 22
       exchange)
   * - 150=E and 150=5 on one order issue back to back. The 150=5 needs its
       own slot for the end of its 41 and one for its second variant.
     - medium
     - A replaced report with an undecided op on its entries waits until
       that op is five cycles ahead. Reports of one session are at least
       nine cycles apart, so this needs a backlog.
     - pipe unit test, ``test_report_variants`` (150=5 right behind fills of
       its 41)
   * - Fills F0, F1 and F2 of one order at t, t+1 and t+5. F1 carries two
       variants, so F2 cannot tell which entry F1 leaves.
     - medium
     - A report waits behind an op that was itself issued with two
       variants, as behind two ops.
     - pipe unit test, ``test_forwarding`` (fills queued back to back) and
       ``test_report_variants``
   * - A PossDup resend that will be dropped counts as an op on the entry,
       so a fill behind it takes the second variant or waits.
     - low
     - None. The drop is known only at L2 from the expected number, which
       is not forwarded to issue. The dropped op costs an empty slot and,
       with a second op on the entry, a wait.
     - pipe unit test, ``test_report_variants`` (PossDup fills and cancels)
   * - The note placed the insert at R5 to L2 at the report's R2 and gave a
       23-cycle decision for the worked case.
     - low
     - The architecture gives the stages as built (R7 to L2 at R6 for
       variant A).
     - architecture, `Report spacing`
   * - Empty slots behind replaced reports and reports with two variants
       cost issue cycles at the target load.
     - low
     - None. At most about 0.12 ops a cycle arrive at the target load.
     - ``throughput``, ``throughput_host``, ``throughput_xonly`` (decision
       maximum 21 and 20)

Hazards of the editors' register files
--------------------------------------

These hazards were worked out with the design of the editors' register files.
The change follows the architecture's area revision and had no separate
review.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A beat after the first of its message reads the context of another
       session, because its session was not the one named a cycle ahead.
     - high
     - A stalled beat reads its own session again. The scheduler names the
       session of the beat it loads into its output register, and on
       client out the merger's whole messages make it the session of the
       beat before. The editor asserts that every such beat was read at its
       own session, and the scheduler that each loaded beat has the session
       it named.
     - editor unit test (random idle cycles and output stalls); hold unit
       test; every top-level test
   * - A beat reads the word of a session that was written in the cycle
       before it, or in the cycle of its read, and gets the old word.
     - high
     - The write-back register and the register behind it are compared with
       the session read and forwarded, and a digit write in the cycle of the
       read is forwarded the same way. Shadow copies written in the cycle of
       each beat check the result in simulation.
     - editor unit test, ``forwarding`` (one session back to back, and two
       and three sessions in turn, so each source is used); each forward
       removed in turn was caught
   * - A message's first beat on client out reads a register file at the
       wrong session.
     - low
     - A first beat takes its context from the descriptor, and its digits
       are not used before the second beat, which the preparation cycles
       forward. The counters of 34 stay in flip-flops, read in the cycle of
       the first beat.
     - editor unit test, ``-GOUT=1``

Review of completion order across directions
--------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A refusal of Q1 waits at issue behind a D that repeats Q1's 11 (two
       cycles, or nine when a report of Q1 is in flight), and a client D on
       Q1's account that completes one to three cycles after the refusal
       issues first. Its open-notional check misses the release.
     - high
     - Every exchange op carries a count of the client ops that arrived up
       to its cycle, and only the older head issues, so a held head holds
       the other direction too. Exchange ops still pass a client op that
       waits for a reject credit. The refusal takes its key as committed and
       no longer waits for inserts of it, because the entry it ends belongs
       to an order that has already left. The decision maxima are 20 client
       and 21 exchange under the target load (``throughput``, seed 1), 21
       and 21 with refusals (``refusal_load``) and 24 and 22 with ClOrdID
       matches in flight (``hash_match_flight``).
     - pipeline unit test, ``test_refusal_order`` (refusal raced by an
       insert of its key, a D one to three cycles behind, behind none, one
       or two fills, two of which hold the refusal at issue), and the order
       of every issue checked in every pipeline run; ``refusal_load``,
       ``throughput``
   * - A later order that repeats the ClOrdID and the 34 of a refused order
       (after a lowered or wrapped 34) is still in flight when the refusal
       issues.
     - low
     - The refusal ends it only if it has decided by then, because the
       refusal ignores inserts in flight. An exact name for the refused
       entry removes the case.
     - pipeline unit test, ``test_refusal_races``, covers the decided case
       only (a refusal with the 34 of a later D once that D has decided)

Review of the third scheduler note
----------------------------------

The third note served every line by earliest effective deadline, with no
runs, and held the design to an ideal schedule plus a pipeline allowance. The
review had the requirements, the specification and the note, and
checked the in-phase case with a model of the ideal written from the
specification. The specification's ideal schedule and the exact count of
added beats were kept. The selection itself was built and measured slower
than the scheduler with runs, so it was not merged (after the table).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 64 sessions alternate 400 and 100-byte orders in phase at the target
       load. Every other round asks exchange out for 64 beats per 42-cycle
       slot, the ideal falls about 1,400 beats behind, 47 messages wait and
       client in drops ``tready``.
     - high
     - Not fixed in the design. The specification now says that the target
       load backs up when every session ends its long orders in the same
       round, and gives this layout. Holding 48 messages would need more
       slots and a longer descriptor queue.
     - ``in_phase`` (listed as a known issue)
   * - A backlog makes messages more than 512 cycles late with no stall, and
       their slack wraps modulo 1,024, so they rank behind newer messages.
     - high
     - The cycle count, deadlines and keys are 13 bits wide, so a backlog of
       24 messages of 129 beats stays inside the half range.
     - ``in_phase``, ``line_rate_burst``
   * - A host message ranks by its first offer and can take 129 beats of a
       busy period that the ideal gives to orders.
     - high
     - The ideal gives no order a cycle in which the design sent a host
       beat (four cycles later at the port).
     - ``sched_host``
   * - A second decision one cycle after a cut-in must cut in as well, while
       the first message's rest is buffered and a quantum is put aside.
     - high
     - Already handled: the second rest takes the buffer and the first is
       read again from its context, which still points at beat 1. The note
       now says so.
     - hold unit test, ``load_21`` phase and assertions
       ``a_buffer_open``, ``a_one_source``; no directed test of decisions
       one cycle apart
   * - The tree's three-cycle-old answer names a session whose last line
       has just left, and the read for the next line needs the context
       update in flight.
     - medium
     - Already handled: a session whose last line is buffered or was taken
       in the last two cycles does not count, the read goes to the stand-in,
       and a read of the session just taken takes its next address from the
       update. The note now says so.
     - hold unit test, assertion ``a_read_open``
   * - A message split at every line pays a beat per segment that gains
       bytes, which the ideal with one segment does not pay, so the lag
       builds up over a busy period.
     - medium
     - The ideal's N now counts what a split at every line costs: a beat per
       started 8 bytes that 9 gains, that 34 gains in its line, and one when
       10 spans two lines.
     - ``throughput``, ``in_phase`` (scoreboard)
   * - A 34 that spans two lines, and a 34 that shrinks, break a count per
       line.
     - medium
     - The count is per beat, as the editor places the digits: new digits
       in the beat of the first old digit, old digits removed where they
       are, and 10 counted the same way. A shrinking segment costs no cycle.
     - hold unit test, added-beat check of every segment against the
       editor's output (9,568 segments at seed 1, 857 with added beats, 57
       without a first beat, 34 in the second line in the ``grown`` phase)
   * - A follower waiting behind the 8 slots is not seen, so its predecessor
       keeps its end key and the follower can be later than the allowance.
     - medium
     - Not fixed. The specification states that the bound assumes the
       follower is in a slot or at the head of the writer's queue. Per-session
       links in the descriptor queue would lift it.
     - none
   * - D is not seen at a port.
     - medium
     - The ideal takes D where the decision latency is measured
       (``u_risk.o_dec_valid``), so the check runs in RTL simulation only.
     - scoreboard
   * - The tree's tie rule differs from the ideal's.
     - low
     - Not built. The scheduler keeps its runs (below), so a message in
       progress with a follower is not interrupted, and the tie rule was
       tried only with the selection of the note.
     - none
   * - A host write of an outbound counter between a message's start and the
       editor's read makes its count wrong.
     - low
     - Not fixed, and stated in the note. Only the count is wrong, and it
       times the scheduler's choices alone.
     - ``out_seq_race`` (every forwarded 34, 9 and 10 under counter writes)

The selection of the note was built as described: keys from the follower's
deadline less the remaining beats or from the end key, no runs, the buffered
line checked against its session's key when granted, and a buffered line
dropped only while a new read could still arrive in time. On
``throughput_same`` at seed 1 its first byte reached 65 cycles, against 28
with runs. In that test three 105-byte orders of one session often end in
one segment, 13 beats apart at the input, and each takes 14 or 15 beats on
exchange out. Served just in time, the first of them leaves no slack, so the
chain slips by one or two cycles per order. The rest of a cut-in's first line
also holds the only line buffer, so the next line of the same message is read
two cycles late. Margins were then added one at a time. Follower keys 8, 32
and 64 cycles earlier, end keys 64 and 256 cycles later, new messages cutting
in 4 and 12 cycles before they must, the session in progress going on unless
another is due 8 or 32 cycles earlier, and a message just started read first
and allowed to displace a buffered line. Together (64, 256, 12 and 32) they
brought ``throughput_same`` to 33 cycles at seed 1, but ``throughput`` rose to 62
cycles at seed 1 and ``in_phase`` to 299 cycles at seed 1, against 35 and 130
with runs. A second attempt gave an open message with a follower a key that
does not move as it is served, the follower's deadline less all the
message's beats, so that urgent messages stop taking turns line by line. It
reached 33 cycles on ``throughput_same`` and 290 on ``in_phase`` at seed 1
with the same margins, and 68 and 456 with follower keys 8 cycles earlier and
no end margin. The built scheduler therefore keeps its runs, with the 13-bit
deadlines and the exact count of added beats.

Release fixes
-------------

These faults were found in the design and its known issues on the way to a
release. Each changed the design, so each was fixed and covered the same way.
The rows on the duplicate's hand-on, the G behind a marked insert, the
abandoned gap fill and the side encoding came from a review of the pipeline's
release fixes, read from a design note and the documents after the fixes were
built.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A host stops reading ``m_copy``. Client out stalls after one beat,
       and both inputs stall behind it.
     - high
     - COPY_ENABLE in CONTROL[1], set after reset, sampled at the first beat
       of each client-out message and held to its last, so the copy never
       holds part of a message and client out never waits for a copy that
       is off.
     - host unit test, ``test_copy_enable``; ``copy_enable``
   * - An insert finds every free place of its key held by claims in flight,
       and the claim it waits on commits while an older held place is left
       free. Or a cancel one cycle ahead ends an entry in a slot of the
       insert's full group. Either way the insert is refused as table full
       with a place free once every older op is counted.
     - medium
     - An insert's place is chosen at L2. The index keeps, by tag, the free
       state of its four slots and eight stash entries from the probe,
       updated by every older delete and commit, and the risk unit takes the
       first free one with the op at W counted. Deletes of a key inserted in
       flight take its place as resolved at L2, and the mover keeps out of
       the buckets of inserts still open.
     - pipeline unit test with ``-GSTASH_TESTS=1``,
       ``test_table_full_races``; ``table_full_race`` (1,024 and 8,192
       orders); ``rejected_claim``, ``order_occupancy``
   * - Every order entry is in use, a 150=4 ends one, and a D issued one to
       four cycles behind it is refused as table full. The freed index went
       through the return queue and the RAM before the free list counted
       it, about four cycles.
     - high
     - Returned indices, and then the head of the return queue, fill the
       two-entry prefetch buffer ahead of the RAM, and the next-take count
       includes them. An assertion checks that no queued or pending index
       is held back from the next take.
     - pipeline unit test, ``test_table_full`` (a D right behind the cancel
       that frees an entry of the full table) and ``test_forwarding`` at
       seed 3

   * - Orders A and D are live and an older op that claimed A held pipeline
       tag 0. A 150=5 on A decides, then a client D repeating D's ClOrdID
       takes tag 0 and is refused as a duplicate, then a 151=0 fill on D
       reaches R2 while that D is in flight. R2 resolves the fill from tag
       0's old record (A's index), so the fill ends D with A's side,
       quantity and price, and open buy goes below zero.
     - high
     - R2 resolves a probe that is tentative on an owner still in flight from
       the committed index, as R6 does, and takes an insert's price only for
       a key with no entry. At L2 every older op has decided or is at W, so
       its records are current.
     - pipeline unit test, ``test_reused_tag`` (fails before the fix with
       ``a_open_qty_not_negative``); ``dup_report_burst``
   * - A client session expecting 34=1 sends ``35=4|34=1|123=Y|36=5`` and
       then D with 34=5 and 34=6 in one segment. The gap fill moved the
       expected number to 2 only, so both D went to the admin queue as
       gaps and the client got no outcome for them.
     - high
     - A gap fill with the expected 34 and a clean 36 above it sets the
       expected number to its 36 through the same session-state write as a
       reset-mode SequenceReset, so the ops right behind it see it. They
       are rejected as stopped.
     - pipeline unit test, ``test_gap_fill``; ``gap_fill_new_seq``,
       ``gap_fill``
   * - A position limit of 10 lots, a 54=5 for 8 lots is open, and a 54=3
       (Buy minus) for 6 lots is refused as over the position limit,
       because only 54=1 counted as a buy.
     - high
     - One package function decides buy (1 and 3) or sell (every other
       side) at the lookup, the report update and the end of a replaced
       order.
     - pipeline unit test, ``test_position``; ``buy_minus``
   * - ``i_rst_n`` falls just after a clock edge with traffic on both inputs.
       Until the next edge the registered tready of each input is still
       high, so a beat is taken and lost, and the registered output valids
       and AXI4-Lite responses can still complete a transfer.
     - high
     - Every stream input's tready, every stream output's tvalid,
       ``s_axil_bvalid``, ``s_axil_rvalid`` and ``o_irq`` are gated with
       ``i_rst_n``, with an assertion in each module.
     - front, host, editor and hold unit tests (first cycle of a reset
       under traffic); ``reset_traffic`` with the reset check on every
       cycle of reset
   * - A cancel issued a few cycles after the D of its key finds the key only
       as the D's claim and takes its place from the D's record at L2. Once
       the D commits, the mover moves the key (out of the stash, or at level
       2 with a stash key taking its slot), and the cancel deletes at the old
       place: the stash key's entry is lost, or the cancelled key stays with
       a freed index.
     - high
     - A probe records the insert whose claim it found on each key. When
       that insert decides, the place it leaves the key in becomes the
       probe's matched place, which the mover keeps off until the op
       decides.
     - pipeline unit test with ``-GSTASH_TESTS=1``,
       ``test_move_behind_delete`` (levels 1 and 2), and the default run
       at seed 13, which failed by one stash insert; assertions
       ``a_follow_claimed`` and ``a_owner_decides``
   * - An abandoned SequenceReset with 123=Y, the expected 34 and a 36 above
       it would move the expected number to its 36 if the new gap-fill rule
       applied before the overflow rule.
     - medium
     - None needed in the design: the overflow rule runs after the sequence
       check and clears the sequence write of every abandoned session-level
       message, so the number stays and the session stops with an admin
       record.
     - pipeline unit test, abandoned gap fill case
   * - ORDER_INSERT with w7 = 3 or 0x33: the specification did not say which
       encoding of the side a command carries, now that 3 is a buy.
     - low
     - The specification gives w7 as the FIX character, 0x31 and 0x33 buys.
     - pipeline unit test, ``test_position`` (host insert with side 3)
   * - D1 and a duplicate D2 of an absent key K a cycle apart, and a 150=4 or
       ORDER_END on K that finds only D2's claim. D1 commits and D2 is
       refused, and the mover could move K before the end deletes at the
       place that D2 hands on.
     - high as reported
     - None needed: D2's matched place is set from D1's place when D1
       decides, a cycle before D2 hands it on, so the mover keeps off it.
       A copy of the index without that hand-on fails the test at both
       levels.
     - pipeline unit test with ``-GSTASH_TESTS=1``,
       ``test_move_behind_duplicate`` (levels 1 and 2, cancel and host end)
   * - A 150=4 with 41=K at t, a D that reuses K on another account,
       instrument and side at t+1, and a G on K at t+5. The G issued at
       once and was checked and booked against the old entry after the
       cancel had ended K and the D had inserted it.
     - high
     - The issue stage marks an insert issued within 14 cycles of another
       insert of its key, or of a report or host end naming the key by 11
       or 41, and a G waits while its 41 names a marked insert in flight.
     - pipeline unit test, ``test_replace_behind_claim`` (fill and cancel
       on 41 as enders, each taken or dropped as a PossDup)
   * - A 151=0 fill ends K (on a multiplier-50 instrument), a D takes K
       again on a multiplier-20 instrument two cycles later, and a partial
       fill on K issues behind it. The fill's probe found the old entry, so
       the lookup read the old multiplier, and the new entry's open and
       filled notional moved at 50. A host ORDER_END in the same race
       released the new entry's reservation on the old entry's account.
     - high
     - The forwarding keeps each insert's multiplier and lends it at R2 to
       an entry inserted in flight on another instrument. A report's fill
       is \|LastPx\| x LastQty at R1, scaled at R5 by the multiplier of each
       entry (this replaces the fourth notional multiplier). A host end
       takes account, instrument and side from the entry it ends.
     - pipeline unit test, ``test_reinsert_in_flight``;
       ``dup_report_burst`` (seeds 1 to 8 at both builds)
   * - Exchange out ended a segment after a message's first quantum, with
       the same session following, because the quantum's last beat took
       ``tlast`` whenever the message's next line was not buffered yet.
     - medium
     - The last beat of a quantum waits while nothing is picked and takes
       ``tlast`` only when the pick is of another session. A cut-in's first
       beat takes it only when another session's beat follows.
     - hold unit test, segment-end check on the scheduler's output;
       top-level segment-end check of the output monitors
   * - At the target load an order already past its due cycle waited for
       another session's whole run, far past the ideal schedule plus 24.
     - medium
     - A cut no longer sets aside a message whose first beat has not left,
       a quantum set aside resumes right after the cut's first line, and the
       hand-over keeps a new message that is due later from starting a run
       while an ended session's follower waits. This meets the bound at the
       smallest build. At 64 sessions 3 orders over 5 seeds still miss it,
       the worst 36 cycles after its ideal first byte, and two further
       changes to the runs did not clear them.
     - ``throughput_same`` and ``throughput`` against the ideal schedule,
       and ``target_start`` at 8 and 64 sessions
   * - A cut-in found the scheduler's output beat stalled and gave it
       ``tlast`` at once. When the egress offered another message before
       the stall ended, the cut did not follow, and the segment ended inside
       a message whose session went on. A waiting last beat released for a
       cut-in did the same when the new message passed its deadline in the
       next cycle.
     - medium
     - The egress keeps its offer while the scheduler owes a cut, and both
       cases owe it, so the cut follows the beat that it ended. Assertions
       check the offer and the cut.
     - hold unit test, segment-end check at seeds 1 and 5
       (``a_cut_kept``, ``a_offer_kept``)
   * - At line rate on client in, client in dropped ``tready`` for about 100
       cycles around a session flush. The last beat of a quantum waited for
       the pick, so every read of the next line that a write delayed cost
       exchange out a cycle.
     - medium
     - The beat leaves without ``tlast`` while the buffer reads its
       message's next line, and that line is picked first in the next cycle.
     - ``flush_line_rate``; segment-end checks of the hold unit test and of
       the output monitors
   * - A report issued after an ``INSTR_WRITE`` is answered acts on an
       entry that a D in flight, issued before the write, put on the written
       instrument, and is priced at the multiplier that the D read.
     - medium
     - ``INSTR_WRITE`` is answered at W, once every op issued before it has
       been decided, so no op issued after the answer resolves through an
       older op's read of the table.
     - pipeline unit test, ``test_multiplier_write_race``;
       ``host_write_race``
   * - A message whose 10 starts in the last two bytes of a stored line
       ends a segment on exchange out one byte before its end, and its
       final SOH leaves later as a segment of its own, after other
       sessions' beats.
     - high
     - The editor writes the new digits of 10 into the lanes of the old
       ones, so 10 never moves a byte between beats, and the scheduler no
       longer counts 10 among the fields that add beats.
     - editor unit test, ``split_checksum``; the output monitor's quanta
       check with the gains of 9 and 34 taken from the model, in
       ``exchange_quanta``, ``sched_host`` and the tests that run it
   * - Beats of different sessions end messages in consecutive cycles
       while the client op queue is nearly full. Up to five ops are then in
       flight between the decoders and the queue behind one report of
       space, one more than the queue still held, and an order is lost with
       its exposure.
     - high
     - Each op queue reports space only while it can take every op that
       the path from input to queue may still deliver: the margin is the
       path's depth plus one, so space is reported at three ops or fewer of
       its eight. An assertion on the queue's write fires on any overflow.
     - ``op_burst`` (fails without the fix), ``credit_starve``; the
       pipeline unit test's refusal burst; ``make exposure-long``, whose
       run at seed 108 first showed the loss

Review of the scheduler's release fixes
---------------------------------------

The three scheduler changes above were reviewed from a design note and the
documents alone, after they were built. Each finding was then run at the
ports with a top-level test written from the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A cut-in into the last quantum of a message whose follower is past
       due starts a run, and the follower waits for all of it.
     - medium
     - A cut into a message's last quantum that starts no run was tried and
       never fired: the hand-over already denies that run. The late orders
       come from a short order that cut in and whose rest waits behind
       other sessions' runs. The yield to every earlier urgent started
       message (below) removed them.
     - ``sched_runs`` (passes)
   * - Two sessions end messages a cycle apart while their next messages
       are past due. Only one hand-over is kept, so a run of the first
       keeps the second waiting.
     - medium
     - None of its own. Same family and same test as the row above.
     - ``sched_runs`` (passes)
   * - The message denied its run goes first after the hand-over whatever
       its key, so an open message with an earlier effective deadline waits
       for it.
     - medium
     - None of its own. Same family and same test as the first row.
     - ``sched_runs`` (passes)
   * - A host message starts on a session whose next message is past due
       and not yet offered, and the message waits for all of it.
     - medium
     - Not seen at the ports: no late order waited for a host message of
       its session that started after its decision. The ideal schedule
       holds an order behind each host message of its session that exchange
       out started by the order's T + 4, so it keeps session order there.
     - ``sched_host`` (passes)
   * - A cut kept wanted through a stalled beat follows another message
       than the one it was made for, splitting a segment or interleaving a
       session.
     - high
     - The egress keeps its offer while a cut is owed, so the cut follows
       the beat it ended (the third row of the release fixes above).
     - ``sched_stall``: no split segment or session at 30 seeds (20 at
       the smallest build, 10 at the default), 28 of which reach a cut
       behind a stalled beat; hold unit test
   * - A waiting last beat delays a cut-in by one cycle.
     - low
     - The last beat now leaves while its message's next line is read, so
       it waits only when no line of its message is on the way.
       ``throughput_same`` keeps a maximum of 27.
     - ``throughput_same``, ``flush_line_rate``
   * - The note's "a cut no longer sets aside a message that has not
       started" can be read as "no cut".
     - low
     - The architecture's Cut-in section states that the cut goes in and
       the interrupted message's first quantum goes on after the cut beat.
     - document

Review of the pick-order and decision-pipeline changes
------------------------------------------------------

The exchange-out pick order with its deferred run, the R5 and R6 changes of
the order forwarding and the op queue margin were reviewed from a design note,
the requirements and the specification, after they were built. The review
worked concrete cases through the documents and reported the faults below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An end in the window, older than the owner of a key inserted at W,
       returns the owner's index; the insert resolved from the stale base
       leaves its key absent from the table.
     - high
     - An owner at W in the R5 cycle takes its entry from the W record, not
       from the base read before W.
     - pipeline unit test, ``test_insert_into_freed_index``;
       ``insert_end_race``
   * - Several short new messages without a follower each take a quantum
       ahead of an urgent line that has started, so the urgent line's
       follower may pass its bound. The review's worked case put the
       follower's first byte at 1,138 to 1,150 against a bound of 1,145.
     - medium
     - None in the design. A top-level test sets the case up at the ports,
       six short orders ending around a follower's completion, and 12 to 14
       followers a run pass the specification's bound, by up to 8 cycles
       with 8 messages waiting.
     - ``sched_ahead_quanta`` (listed)
   * - The architecture did not state where an owner at W takes its R5 base,
       nor that a deferred line starts its run when it is urgent.
     - low
     - Both are stated in the architecture, under the order forwarding and
       the pick order.
     - document

A yield for every new message, tried and not kept
-------------------------------------------------

For the case of ``sched_ahead_quanta`` a change was designed, reviewed from
its design note, the requirements and the specification before it was
built, and then built and run: every new message longer than one line, not
only one with a follower, yields to a buffered urgent line that is ahead of
it. The review worked the rule through the documents and found the faults
below. The first two were fixed in the trial, and a top-level test,
``sched_yield_handover``, was written from the first.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A short order yields through the whole rest of an urgent line, and
       the line's follower, older than the order and with a follower of its
       own, is then offered in its place and starts a run of about 50
       beats.
     - medium
     - In the trial, a message that yielded is noted until it is taken, and
       while it waits no message of another session starts a run. The
       orders late in the test were not the noted one: they were younger
       short orders that the egress had not yet offered, because it offers
       the oldest message first, so the follower still started its run ahead
       of them. Not kept.
     - ``sched_yield_handover`` (on the trial)
   * - A message due exactly at a boundary yields and can then no longer
       cut in, while the same message due a cycle later cuts in.
     - low
     - In the trial, no message yields in the cycle of its deadline. The
       test's boundary rounds never set the case up: the order's first
       beat left one or two cycles before its due cycle in all 32 rounds.
       Not kept.
     - ``sched_yield_handover`` (case not reached)
   * - The architecture's yield rules had to be rewritten with the change.
     - low
     - Written for the trial; the architecture keeps the rules of the built
       design.
     - document

Measured on the trial against the built design, late orders against the
specification's bound with at most 8 messages waiting: ``sched_ahead_quanta``
fell from 12 to 14 followers a run (worst 8 cycles) to 3 and 5 short orders
(worst 4), and ``sched_runs`` and ``sched_cutin`` each lost one late order;
``sched_yield_handover`` rose from one to three late followers a run (worst
9 cycles, with neither of its cases set up) to 3 to 18 short orders (worst
49), and ``in_phase`` had 503 orders past
the testbench's follower bound against 500. Because the worst lateness grew
from 9 to 49 cycles, the built design keeps its yield for messages with a
follower only, and ``sched_ahead_quanta`` stays a known issue. The test of
the trial is not in the regression, since the built design never sets up
either of its cases. A short
message waits behind an older message's run because the egress offers the
oldest message and the scheduler sees no other deadline; choosing the offer
by deadline would change the egress and its timing path into the scheduler.

Yield to every earlier urgent started message
---------------------------------------------

A new message with a follower compared its own deadline only with the key of
the line buffered or being read, so it could cut in or be picked while
another session's started urgent message waited elsewhere, and once started
its own key passed that message for good. The change compares the deadline
with the earliest key of the urgent open messages of other sessions than the
run's (the lead line, and the comparison tree's choice with the key it was
chosen by), and a message with a follower that has such a message ahead of it
neither cuts in nor is picked. It was reviewed from its design note, the
requirements and the specification before its RTL, and the findings were
then run at the ports.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A short order without a follower cannot cut into a run while another
       session's started message is ahead of it, although that message cannot
       be served during the run either, so the order waits for the whole
       run.
     - high
     - The yield and the cut-in rule apply to messages with a follower only,
       whose key drops when they start. Built that way from the note's first
       version, which blocked every cut-in and left 29 and 31 followers past
       the bound in ``sched_ahead_quanta`` against 12 and 13.
     - ``sched_ahead_quanta``, ``sched_cutin``
   * - The message that yielded starts a run once the urgent message's key
       has passed its deadline, and passes it again, one quantum later.
     - medium
     - Tried: a new message, the hand-over's own follower included, started
       no run while a key was earlier than its effective deadline. It left
       ``sched_cutin`` at seeds 1, 9 and 12 at 8 sessions and seed 2 at 64
       with 1 to 3 orders up to 32 cycles past the bound, where the built
       change leaves none, so it was not kept.
     - no test sets up the case; ``sched_cutin`` measured the trial
   * - The tree's choice is three cycles old. With its key of the current
       cycle, a message that was chosen and has since sent a quantum can
       hide a second one whose key is now earlier.
     - medium
     - Tried: the key the tree compared, taken from the tree with its
       choice, on the grounds that keys only grow as beats leave. An
       assertion of that showed it false: the deadline of a message's
       follower can move earlier (from scheduler cycle 1041 to 972 in one
       cycle in the hold unit test at seed 1, and the assertion also fired
       in ``refusal_random`` and ``refusal_load``), so the old key could be
       later than the true one. The cause of the move was not traced. Not
       kept, since the scheduler tests gave the same figures with the key of
       the cycle. The case remains for the three cycles of the tree's
       latency.
     - not covered; listed as a known weakness
   * - The hand-over's own follower, long and with a follower of its own,
       starts a run while another session's started message is ahead of it.
     - medium
     - Tried with the second row and not kept, for the same figures.
     - no test sets up the case; ``sched_cutin`` measured the trial
   * - The run's session leaves the tree with a key of zero, which near the
       counter's wrap could rank before every other key.
     - low
     - No fault: the whole key is zero, its open bit included, so the entry
       ranks below every open message whatever the counter.
     - none needed
   * - The architecture's yield rules, its example and the first-byte budget
       contradicted the change.
     - low
     - Rewritten with the change.
     - document

Host messages behind orders of their session
--------------------------------------------

A host message on exchange out started as soon as its session had nothing
open, so an order of the session that was still undecided, or decided and
waiting behind other messages, waited for the whole host message. In
``sched_host`` at seed 3 on the smallest build, session 1's order 1_46 (last
input beat 15473, decided 15493) waited for a host message that started at
15494 and, interleaved with 8 waiting messages, ran to 15788. Its first byte
left 176 cycles past its bound, and the next order of the session 172 past.
The ideal schedule sends both first, because the host message started after
their T + 4. The change makes a host message wait while a message of its
session sits in one of the egress's slots, for at most 511 cycles. It was
reviewed from its design note, the requirements and the specification
before it was merged.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - A descriptor reaches its slot about 7 cycles after the order's last
       beat, so an order that ends just before the host message is picked
       is not yet seen, and waits for the whole host message.
     - high
     - The host message also waits while the writer streams a segment of
       its session and for 7 cycles after, so every host message waits at
       least 8 cycles at the head. Only an order whose last beat opens a new
       segment of its session and reaches the writer after the pick is
       still missed, which the specification states.
     - ``sched_host`` at seeds 1, 2, 3 and 5 (default) and 2 to 7
       (smallest), no late order; no
       test sets up the remaining case
   * - Orders of a stopped session are rejected and wait in their slots for
       reject credits, so a host message of that session waits for them,
       up to the 511 cycles.
     - medium
     - Not changed. The wait is bounded, and the specification states it.
     - ``host_wait_cap`` (the limit)
   * - With 8 messages waiting an order can wait over 511 cycles. The host
       message then passes it, and the order misses its bound.
     - medium
     - Not changed. Before the change the host message passed such an order
       at once. The limit keeps a session that never drains from holding
       its host messages for good.
     - ``host_wait_cap`` (the limit; its passed orders met their bound)
   * - The first wording of the specification was untrue at the ports: it
       omitted missed orders and said the host message starts after the
       limit, where it only stops waiting for the orders.
     - high
     - Reworded under Host transmit queue. The rule that an order waits for
       a host message started by its T + 4 stays in Ideal schedule, since
       it bounds the orders, while the host message's own wait is the host
       queue's behaviour.
     - document
   * - A held exchange-out host message holds host messages bound for
       client out behind it.
     - low
     - Not changed. The host transmit queue has one head for both outputs,
       and its messages leave in the order the host sent them, as before.
       The extra wait is bounded by the limit, and the specification states
       it.
     - ``host_wait_cap`` (the limit)
   * - The 511-cycle limit did not release a host message: after it, new
       messages of its session, which rank above host messages, were picked
       at every boundary, and the host message left only when the session
       had sent its last order (``host_wait_cap`` at every seed, about
       2,300 cycles).
     - high
     - After 511 cycles of waiting for its session's messages the host
       message is overdue, and no new message of its session starts or cuts
       in. After 511 cycles at the head for any reason it is aged, and its
       quanta rank above new messages. Found by the test after the review.
       A first version with one count of every cycle passed an order that
       had just been decided, behind a host message that the pick order had
       held (``sched_host`` at seed 2 on the smallest build, 21 cycles past
       the bound), so the two counts are kept apart.
     - ``host_wait_cap``, and ``sched_host`` at seeds 1, 2, 3 and 5 on the
       default build and 2 to 7 on the smallest
