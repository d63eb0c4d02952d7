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
issue. The issue stage, the cuckoo tables and the instrument entries are in
``alb_lookup``, and the order table, exposure state, checks and decisions are
in ``alb_risk``. The records between them (``issue_t`` and
``risk_feedback_t``) are internal to the pipeline. Every op that depends on
an older op in flight takes the older op's result by forwarding at the stage
where it needs it, so no op waits at issue for another op to finish.

Stages
~~~~~~

Cycle I is the cycle in which an op is chosen. Every op, traffic or
background, passes the same stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - I
     - issue
     - choose one op, take a reject credit (client op that can be rejected),
       take an order index (D, G, ``ORDER_INSERT``)
   * - I+1
     - address
     - index, Symbol and Account RAM reads
   * - I+2
     - probe
     - key compares against the RAM words, the stash and the window of
       pending index writes; an insert claims its slot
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
   * - I+6 to I+11
     - R2 to R7
     - leaves notional, notional, collar, the op's own changes
   * - I+12
     - L0
     - exposure, limit and token state read
   * - I+13
     - L1
     - decided changes forwarded, candidates with and without the op ahead
   * - I+14
     - L2
     - sequence check, checks, decision, order entry and key state resolved
   * - I+15
     - W
     - decision out, every index, table, free-list and state write

Every op writes the index window, the order table, the free list, the
session state and the exposure state at W and nowhere else. A background op
therefore never holds a RAM cycle that a later traffic op needs. The index
RAMs are 1R1W, so reads at I+1 and writes at W never meet.

Issue
~~~~~

Three sources feed the issue stage: the client op queue, the exchange op
queue and the background queue. Traffic ops are chosen round robin between
the two directions. A client op that can be rejected waits only for a reject
credit, and then the exchange queue is served instead. The background queue
holds host commands in the order that the host wrote them and the mover's
moves. Its head issues in a cycle in which no traffic op is ready, and once
it has waited eight cycles it takes the next cycle, which delays a traffic op
by at most one cycle. Each direction issues at most one traffic op per four
cycles, so at least half of all issue cycles are free.

The order table has one read port. A report reads its entry of 11 at R0 and
its entry of 41 at R1, so an op that reads the table at R0 does not issue in
the cycle right after a report. This is a port conflict of one cycle and
does not depend on what the report finds.

Command queue and the host
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every host request that an op can see goes through one in-order command
queue: table commands, ``SESSION_WRITE``, writes of ``SESSION_KILL`` and
``ACCOUNT_KILL``, and ``SESSION_RELEASE``. The pipeline keeps its own copy of
the kill bits and the stop bits and changes them when the command issues, so
an op issued before the command sees the old value and an op issued after it
sees the new one. The host unit sends each register write as a command and
returns the AXI4-Lite write response when the pipeline reports that the
command has issued (``o_cmd_issued``). A host that writes a limit and then
clears a kill bit therefore never lets an order see the clear before the
limit, and a release written after an expected-number write applies to ops
that see the new number.

Answers of table commands come from W, as for any op, and ``CMD_RESULT``
stays busy until then. Lookup-table commands (slot writes and reads,
instrument writes and reads) also issue as background ops and write their
RAMs at W. An ``INSTR_WRITE`` enters the queue only when both of its
reciprocals are ready.

Order indices
~~~~~~~~~~~~~

A D, a G or an ``ORDER_INSERT`` takes an order index from the free list at
issue and carries it through the pipeline. At W the index goes back to the
list on every outcome except an insert, so rejects, duplicate drops,
sequence mismatches, admin diversions and abandoned messages all return it.
The free list and the order table hold ORDERS + ``ORDER_SPARE`` indices,
where ``ORDER_SPARE`` (32, the number of tags) covers every D and G that can
be in flight, so the list is never empty at issue.

Table full is decided at L2 from the count of committed entries against
ORDERS. The count changes at L2 (insert +1, end -1), so the op behind reads
the count that every older op left, and the result matches a model that
never sees indices in flight. A stash with no free entry is also table full.
An assertion checks at every cycle that free, committed and in-flight
indices add up to ORDERS + ``ORDER_SPARE``.

Window of pending index writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ClOrdID index keeps a window of every index change that has not landed
in its RAM. An entry is created at probe time by every op that may change a
key (an insert claim of a D, G or ``ORDER_INSERT``, the possible end of an
entry by a report or ``ORDER_END``) and by every mover move. It holds the
way, bucket and slot, the key, the order index, the owner's tag, and whether
the change is undecided, decided or landing. At W the owner decides it: a
claim becomes an insert or vanishes, a possible end becomes a delete or
vanishes. Decided entries stay until their RAM write has landed.

A probe compares its key with the RAM words of both buckets, the stash and
the window, and takes three things: the committed location and order index
of the key (after every decided window entry), the newest window entry on
the same key that is still undecided (its tag, slot and order index), and the
slots that undecided entries hold in its buckets. A key that a decided entry
deletes counts as absent, a key that a decided entry inserts counts as
present, and a slot that any entry holds counts as taken. Two window entries
can name one slot (a delete and then an insert into the same slot, or two
claims of one key), and the newest one decides what a probe sees.

An insert claims a free slot of either bucket, or a stash entry. When the
key is present, the claim takes the key's own slot, because the insert can
only commit if an older op ends the entry first, and then the delete lands
before the insert.

Forwarding
~~~~~~~~~~

Exposure is forwarded by account and instrument in ``alb_exposure``. State is
read at L0, the changes of ops that have decided but not landed are added at
L1, and the op one cycle ahead is still deciding, so every sum is formed
with and without its change and chosen at L2. Limit writes and gross clears
are ops too, and are forwarded the same way: the new limits by account, and
a clear as a new filled notional of zero.

Session state (expected numbers, stop bits, kill bits, token settings) is
read and written at L2, so the op behind always sees it. The token bucket is
refilled lazily over L0 to L2 from the state read at L0. When one of the two
ops ahead of it has taken a token or written the bucket for the same session,
the op uses that op's token count and time stamp instead of the refilled
state, and its own take writes that stamp. Orders of one session can thus
issue back to back.

Order entries and key state are forwarded by order index and by tag. Every
op whose probe found an undecided window entry on its key takes, at L2, the
outcome of that entry's owner from a table indexed by tag: whether the key is
present after the owner, at which order index, and the entry's open
quantity, reservation and pending bit. An op whose key is committed takes the
newest entry written to that index by an op that decided after its table
read, from the W register and a ten-deep history of decided writes. The
report's changes that depend on the entry (the old reservation and open
quantity) are subtracted at L2 in ``alb_exposure``, and everything that does
not depend on another op is prepared before L0. The price of an entry never
changes, so the leaves notional starts at R2 from the table read, or from
the stage register of the op that inserts it when that op is still in
flight.

So the duplicate check of a D, the target of a G and the entry of a report
are all decided at L2 from the newest outcome. For example, a fill with
151=0 for order A91 is followed one cycle later by a D with 11=A91. The D
sees the report's possible end in the window, claims A91's slot, and at L2
learns from the report's tag that A91 has ended, so it is not a duplicate
and inserts into the same slot.

Mover
~~~~~

The mover takes stash entries back into the table in background issue
cycles, under any traffic. A move reads the stash key's two buckets as an
op, picks a free slot or an occupant that can move to its other way (two
levels), and writes its window entries at W like any op. A move never starts
on a slot that a window entry holds or that an op in flight has matched
(the probe records the matched slot with the op's tag), and it takes another
candidate or retries later. It writes the new slot before the old one is
cleared, so a probe always finds the key.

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
   * - wait at issue (background op that has waited eight cycles, or a
       report ahead on the table port)
     - 0 to 2
   * - issue to the op at R0
     - 4
   * - R0 to L2
     - 10
   * - decision register (W)
     - 1
   * - decision total
     - 20 to 22, target 24

The number record and the overflow flag of an op are read from
per-direction FIFOs in ``alb_risk`` at R1, at least six cycles after the op
left the decoder, which covers the converter's five.

Outcomes of abandoned messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An abandoned message's op carries the hold writer's overflow flag into R1.
At L2 the sequence check runs first, as for a stored message. A lower 34 with
43=Y is dropped as PossDup. Any other mismatch, and every abandoned message
that passes the check and is not a client application message, gets action
``ACT_ADMIN`` with cause ``ADM_ABANDONED``, stops the session and leaves the
expected number alone. A client application message with the expected 34 is
rejected with ``RSN_OVERFLOW`` and consumes its number. No check runs and
nothing else changes, and its order index goes back to the free list.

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
