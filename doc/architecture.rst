Albireo-PTR microarchitecture
=============================

This document describes how the block is built inside: the units, the records
that pass between them, and the timing contracts that keep them in step. What
is seen at the ports and registers is specified in the Albireo-PTR interface
specification, which wins wherever the two disagree.

Overview
--------

Everything runs on ``i_clk`` with one synchronous active-low reset. Each
direction has its own front end: ``alb_framer`` classifies the bytes of every
input beat, ``alb_field_decoder`` finds messages and fields, captures the keys
and builds one op per message, and ``alb_decimal`` converts the numeric
fields. The raw message bytes go to the hold buffer of that direction in
``alb_hold_editor``.

One decision pipeline serves both directions. ``alb_lookup`` issues at most
one op a cycle, looks up the instrument, the account and the open orders, and
hands the op on to ``alb_risk``, which runs the checks, keeps exposure and
sends one decision per op to the egress of the op's direction. Rejects go to
``alb_host`` as compact records, and it formats the reports and merges them
into client out.

Direction 0 is the client direction (client in to exchange out) and direction
1 is the exchange direction (exchange in to client out). Units that exist once
per direction take a ``DIR`` parameter.

Units and their records
-----------------------

All records are packed structs in ``alb_ptr_pkg``. Every stream between units
below is a valid-only stream: the receiver takes one record per cycle and
never pushes back, unless a ready signal is named.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Record
     - Rule
   * - framer
     - decoder
     - ``framed_beat_t``
     - one per accepted input beat, two cycles after acceptance
   * - decoder
     - converter
     - ``num_beat_t``
     - one per framed beat
   * - decoder
     - hold writer
     - ``hold_beat_t``
     - one per framed beat, same cycle as ``num_beat_t``
   * - decoder
     - lookup
     - ``op_t``
     - one per message that is not garbled, same cycle as the beat with
       ``msg_end``
   * - converter
     - risk
     - ``num_record_t``
     - one per message end with ``msg_drop`` clear, in order, at most five
       cycles after that ``num_beat_t``
   * - hold writer
     - risk
     - overflow flag
     - one per message end that is not garbled, in order, at most three
       cycles after that ``hold_beat_t``
   * - lookup
     - risk
     - ``issue_t``
     - decision-pipeline internal
   * - risk
     - egress
     - ``decision_t``
     - one per op of that direction, in issue order
   * - risk
     - host
     - ``reject_t``
     - one per rejected client op, covered by a credit taken at issue
   * - egress (exchange direction)
     - host merger
     - ``edit_beat_t`` with ready
     - forwarded execution reports, whole messages
   * - host merger
     - editor (exchange direction)
     - ``edit_beat_t`` with ready
     - everything bound for client out
   * - host
     - exchange-out scheduler
     - ``edit_beat_t`` with ready
     - host messages bound for the exchange
   * - egress
     - host admin queue
     - 64-bit beats with ready
     - header beat then the message
   * - host
     - every unit with state
     - ``host_cmd_t``
     - one command at a time; exactly one unit answers with ``host_rsp_t``

Garbled messages produce no op and no number record. Their bytes are stored
and the hold writer marks their descriptor, so the egress discards them
without waiting for a decision. This keeps the op rate of each direction at
most one per four cycles, because a message that is not garbled holds at least
``8=FIX.4.4|9=N|35=X|34=N|10=NNN|`` (31 bytes).

Framer
------

The framer registers the input beat and then classifies its eight bytes in
parallel. ``soh`` marks SOH bytes, ``equals`` marks the ``=`` that ends a tag,
``tag`` marks tag bytes and ``value`` marks value bytes. Whether a field's
``=`` has been seen is the only state carried from beat to beat, one bit per
session held in registers. ``seg_first`` marks the first beat after a
``tlast`` on that input.

A beat is dropped and counted when its session is ``SESSIONS`` or more, its
``tkeep`` is zero or not contiguous from byte 0, or it is partial without
``tlast``. The input's ``tready`` is ``i_enable`` (the init sweep has ended)
and ``i_space_ok`` (the hold writer has room and the issue queue of that
direction is not nearly full).

Field decoder
-------------

A message starts at a field whose tag is 8 and whose value is ``FIX.4.4``,
and ends at the SOH of the first field with tag 10. Bytes outside a message
are discarded and counted (``o_discard_bytes``). A tag-8 field inside a
message ends the current message as garbled at the byte before it and starts
a new one.

``hold_beat_t.store`` marks the bytes of this beat that belong to a message.
``msg_start`` and ``start_byte`` give the first byte of a message in the beat,
``msg_end`` and ``end_byte`` its last byte, and a beat can end one message and
start the next (``end_byte`` below ``start_byte``). When a tag-8 field inside
a message has its ``8`` at byte 0 or in an earlier beat, the ending message
has already stored the ``8=``. The decoder then sets ``start_tag8`` with
``msg_start``, and the new message is those two bytes followed by the bytes
from ``start_byte``. With ``msg_end`` come
``msg_garbled`` and the edit marks. Offsets in ``edit_marks_t`` count bytes
from the message's first byte: the first digit of the value of 9 and its
length, the first digit of the value of 34 and its length, the ``1`` of the
final ``10=`` field, and the message length through its last SOH.

``num_beat_t`` carries up to two numeric value pieces, in byte order (lane 0
first). ``start`` says that the field's value starts in this beat and
``finish`` that its SOH is in this beat. ``bytes`` marks the value bytes in
this beat and may be empty. A field that continues from an earlier beat of its
session has ``start`` clear. ``msg_end`` and ``msg_drop`` refer to the end of
the message after both lanes. A new message never has a numeric field in the
beat where it starts.

The op carries the message type, the flags, the character fields, the
captured strings left-aligned and zero-padded (character ``i`` in bits
``8*i+7:8*i``) and both H3 hashes of every key. The ClOrdID key is the string
with the session in bits 165:160, and the Symbol and Account keys are the
string alone. ``h3_hash`` in the package defines the hash.

Decimal converter
-----------------

Each lane converts a run of digits per beat with a tree of digit pairs and
folds it into the running value as value x 10^n plus the chunk. The running
value stays in carry-save form across beats, because a full multiply and
carry-propagate add cannot close in one 2.56 ns cycle, and one add resolves it
after the field ends. The lane state and the partly built number record of
every session are kept in a context RAM, with a window of write-backs in
flight.

Decision pipeline
-----------------

The decision pipeline takes at most one op a cycle and never stalls after
issue. ``alb_lookup`` holds the issue stage (``alb_issue``), the cuckoo
tables (``alb_order_index`` with its mover ``alb_order_mover``) and the
instrument entries. ``alb_risk`` holds the number-record queues
(``alb_risk_numbers``), the arithmetic (``alb_risk_arith``), the order table
with its forwarding (``alb_order_forward``, ``alb_order_update``), exposure
(``alb_exposure``), session state and the decision (``alb_risk_decide``). The
records between the two units (``issue_t`` and ``risk_feedback_t``) are
internal to the pipeline. An op that depends on an older op in flight takes
the older op's result by forwarding at the stage where it needs it. Two
exceptions remain: a report that names an order touched by an op a few
cycles ahead of it is held at issue for at most eight cycles (see `Report
spacing`_), and a G whose 41 names a ClOrdID that two D in flight both claim
waits until they have decided.

Stages
~~~~~~

Cycle I is the cycle in which an op is chosen. Every op passes the same
stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - I
     - issue
     - choose one op, take a reject credit (client op that can be rejected)
   * - I+1
     - address
     - index, Symbol and Account RAM reads
   * - I+2
     - probe
     - key compares against the RAM words, the stash, the claims and the
       window of decided index writes; an insert claims its slot
   * - I+3
     - entry
     - instrument entry read
   * - I+4
     - R0
     - order table read for 11
   * - I+5
     - R1
     - number record and overflow flag join, order table read for 41, tick,
       lot, collar and notional start
   * - I+6
     - R2
     - entries of 11 and 41 forwarded, leaves notional of both starts
   * - I+10
     - R6
     - entries of 11 and 41 forwarded again, the op's own changes
   * - I+11
     - R7
     - gross change
   * - I+12
     - L0
     - exposure and limit read, token bucket selected for its refill
   * - I+13
     - L1
     - decided changes forwarded, candidates with and without the op ahead
   * - I+14
     - L2
     - sequence check, checks, decision, key presence resolved, session
       state read and written
   * - I+15
     - W
     - decision out, index window, order table, free list and exposure writes

Session state (expected numbers, stop bits, token buckets) is read and
written in L2 as a single-cycle read-modify-write, by traffic and by
``SESSION_WRITE`` alike, so the op behind always sees it. Every other state
is written at W.

Issue
~~~~~

Three sources feed the issue stage: the client op queue, the exchange op
queue and the one-entry host command slot. Traffic ops are chosen round
robin between the two directions. A client op that can be rejected waits for
a reject credit, and the exchange queue is served meanwhile, so ops pass the
pipeline in issue order and not always in completion order. A host command
is an op like any other. It issues in a cycle in which no traffic op is
ready, and once it has waited eight cycles it takes the next cycle, which
delays a traffic op by one cycle at most.

The order table has one read port. A report reads 11 at R0 and 41 at R1, so
a report does not issue in the cycle right after another report. A G does
not read the order table, because the target's account, instrument and side
come with its index slot. The ClOrdID index has one copy of its RAMs per key
(11 and 41), so both keys are probed in the same cycle.

The mover of the ClOrdID index reads in an issue cycle that it asks to be
left empty, like a background op. It gets one when no op is ready, or once it
has waited eight cycles.

Key presence and order indices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An accepted insert takes its order index from the free list at W, and an
ended entry returns its index at W. No index is taken or held in flight, so
the lack of a free index is decided from committed entries only. A slot or
stash entry claimed by an insert still in flight counts as taken, though, so
a stash that only undecided claims fill refuses an insert as table full.
This is listed among the known issues.

A probe of a key finds its committed slot and index (RAM words after the
decided window entries, and the stash), and the newest claim on the key by
an insert still in flight (its tag). An insert claims a free slot, or the
key's own slot when the key is present, because it can then only commit
after an older op has ended the entry, and that delete lands first.

Every claimer records at W, by tag, whether the key is present after it and
at which index (``alb_order_forward``). Every decided op also leaves an event
for each index that it inserts, updates or ends, and the last twelve cycles of
events are kept. A probe result is resolved by starting from the claim
owner's record (when a claim was found) or the committed index, and applying
the events newer than the probe. This is done at R2 for the entry prices, at
R6 for the entries a report changes, and at L2 for the duplicate check of a D
and the target of a G. So a D that follows a fill with 151=0 on its ClOrdID
by one cycle passes the duplicate check and inserts into the same slot.

Report spacing
~~~~~~~~~~~~~~

A report reads its entries at R2 and R6, and an older op's outcome is known
only at its W. A report therefore issues at least five cycles after a report
on the same key (it then reads at R6 after that one's W) and at least nine
cycles after an insert of the same key (it reads at R2 after that one's W).
The issue stage keeps the session and way-0 hash of the 11 and 41 of the
last eight ops for this. Reports of one session arrive at least four cycles
apart and an order is reported by the exchange only after it left the gate,
so the wait is at most one cycle in normal traffic.

A G takes its target's account, instrument and side from the probe. When its
41 names a key that a chain of two or more D with one ClOrdID claims in
flight, it is not yet known which of them inserts, so the G waits at issue
until the chain has decided. This needs a duplicate ClOrdID in flight and is
listed among the known issues.

Forwarding of exposure and tokens
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Exposure is forwarded by account and instrument in ``alb_exposure``. State is
read at L0, the changes of ops that have decided but not landed are added at
L1, and the op one cycle ahead is still deciding, so every sum is formed with
and without its change and chosen at L2. A report's change is complete at
R6, so it joins this scheme like any other.

The token bucket of the op at L2 is refilled over L0 to L2 from the state
read at L0. An op's time is its L0 cycle (issue + 12). When one of the three
ops decided before it took a token of the same session, the op uses that
op's count, refilled by the rate for every cycle since and capped at the
depth, and then writes its own count and time. Orders of one session can
thus issue back to back. A host write of the token settings fills the bucket
at the time of an op issued in the command's cycle, and enters the same
history.

Host commands and register writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Host commands pass the same stages and forwarding as traffic. A limit write
lands at its W, and the exposure unit forwards it to the ops that read the
limits before that, by account. A token setting write fills the bucket in
the same forwarding history as a take. A host read or end of an order entry
keeps the report spacing and the table port rule. Only the gross clear needs
more, because the exposure forwarding carries changes and not a reset of the
filled notional, so the cycle after a clear issues nothing.

The host unit takes one mailbox command at a time, and a command is busy
until its answer at W. A kill-bit or release write is not taken while a
command is busy, so an op that sees the kill bit or release also sees every
command written before it. Kill bits are sampled when an op issues, and a
release applies to ops issued after it, as before.

Mover
~~~~~

The mover takes stash entries back into the table under any traffic. A move
reads the stash key's two buckets in an empty issue cycle and decides in the
next one: a free slot of its own buckets (level 1), or else, after a second
read of the occupants' other buckets, an occupant that can move there (level
2). Its window entries are pushed when it decides, so every later probe sees
the keys in their new places. Every probe records, by tag, the slots that it
matched, and a move never takes a key or fills a slot that an op in flight
has matched or claimed, because that op writes back to the place it found. A
level-2 move is also dropped when an entry of the stash key's buckets
changed between its two reads. A move that meets such a slot is tried again
16 cycles later.

Budgets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - input register and framer
     - 2
   * - decoder end of message, op queue and its head register
     - 3
   * - wait at issue: the other direction wins the round robin, a report
       ahead on the table port, a host command that has waited eight cycles
     - 0 to 3
   * - issue to R0
     - 4
   * - R0 to L2
     - 10
   * - decision register (W)
     - 1
   * - decision total
     - 20 to 23, target 24

The number record and the overflow flag of an op are read from
per-direction FIFOs in ``alb_risk`` at R1, at least six cycles after the op
left the decoder, which covers the converter's five.

Outcomes of abandoned messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An abandoned message's op carries the hold writer's overflow flag into R1.
At L2 the sequence check runs first, as for a stored message, and a
SequenceReset in reset mode has none. A lower 34 with 43=Y is dropped as
PossDup. Any other mismatch, and every abandoned message that passes the
check and is not a client application message, gets action ``ACT_ADMIN``
with cause ``ADM_ABANDONED``, stops the session and leaves the expected
number alone. A client application message with the expected 34 is rejected
with ``RSN_OVERFLOW`` and consumes its number, and no check runs. Every
client op whose MsgType is not 0, 1, 2, 3, 4, 5 or A takes a reject credit at
issue, H included, because the overflow flag is known only at R1.

Hold buffer, egress and editors
-------------------------------

The hold writer packs each session's message bytes into 32-byte lines of a
single-port SRAM, in 64-byte pages linked per message. Every message starts
on a page of its own, so freeing a message returns exactly its pages with one
link write, at the cost of about 32 bytes of slack per message. The open line
of every session waits in a 64-line register file until it fills or its
message ends. At every message end the writer queues a descriptor (start,
length, edit marks, garbled, overflow). The egress pairs descriptors with
decisions in order, discarding garbled messages without one, and reads the
first line of each message ahead of its decision.

On exchange out the scheduler keeps one open message per session and sends
quanta of one stored line (four beats before editing). It serves a newly
decided message's first quantum first, then host messages, then an open
message whose session has another message waiting behind it, then the
session currently streaming in, and otherwise the oldest open message.

An editor takes ``edit_beat_t`` streams. The descriptor on the first beat of
a message gives the session, whether to renumber, and the edit marks. When it
renumbers, the editor writes the session's next outbound 34, sets 9 to the old
BodyLength plus the change in the length of 34, and recomputes 10 over the
bytes it emits.

Host unit
---------

The host unit holds the registers and the command mailbox. A command is
broadcast on ``host_cmd_t`` and exactly one unit answers. It also holds the
reject queue and report generator, the client-out merger, the admin queue and
the host transmit queue, which finds 9, 34 and 10 in each host message to
build its descriptor.

Counters
--------

Every unit drives a vector of one-cycle increment pulses indexed by
``counter_e``. Each counter has one owning unit instance, so the top merges
the vectors with an OR. The discarded-byte counters take a byte count from
each decoder instead.
