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
without waiting for a decision. This keeps the op rate of each session at
most one per four cycles, because a message that is not garbled holds at least
``8=FIX.4.4|9=N|35=X|34=N|10=NNN|`` (31 bytes). Beats of different sessions
interleave, though, so a direction can end a message, and make an op, in
every beat for a while.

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
``tlast``. The input's ``tready`` is low while ``i_rst_n`` is low, and
otherwise it is ``i_enable`` (the init sweep has ended) and ``i_space_ok``
(the hold writer has room and the issue queue of that direction is not
nearly full).

Field decoder
-------------

A message starts at a field whose tag is 8 and whose value is ``FIX.4.4``,
and ends at the SOH of the first field with tag 10. Bytes outside a message
are discarded and counted (``o_discard_bytes``). A tag-8 field inside a
message ends the current message as garbled at the byte before it, and starts
a new one when its value is ``FIX.4.4``.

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
final ``10=`` field, and the message length through its last SOH. The marks
also give the first digit and length of the first 45 and the low ten digits
of 34 in BCD (see `RefSeqNum map`_). A repeated 45 is passed over, never
malformed.

A message that has 1,024 bytes and whose next byte is an ``8`` opening a
field is not cut at that byte when it is the last of its beat, because the
field may be a tag-8 field that ends the message before it. The decoder
waits for the next beat of the session. A ``=`` there makes it a tag-8 field
as above, and anything else ends the message with none of that beat's bytes
(``msg_end`` set and ``store`` clear at ``end_byte``).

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

A flush sets a mark for its session after the beat of its own cycle, so it
never waits for an idle input. The session's next beat clears the mark and
starts from an empty field and record instead of the RAMs or the write-backs
in flight. Older beats write their context back before any newer beat of the
session does, so nothing in flight needs to be cancelled.

Decision pipeline
-----------------

The decision pipeline takes at most one op a cycle and never stalls after
issue. ``alb_lookup`` holds the issue stage (``alb_issue``, with its host
command slot and reciprocal dividers in ``alb_issue_host``), the cuckoo
tables (``alb_order_index`` with its place choice ``alb_order_place`` and
its mover ``alb_order_mover``) and the
instrument entries. ``alb_risk`` holds the number-record queues
(``alb_risk_numbers``), the arithmetic (``alb_risk_arith``), the order table
with its forwarding (``alb_order_forward``) and the stage registers. R6 and
R7 sit in ``alb_risk_r6``, with the order update (``alb_order_update``) of
both variants. The stages L0 to L2 sit in ``alb_risk_l0_l2``, with exposure
(``alb_exposure``), session state and the decision (``alb_risk_decide``). The
records between the two units (``issue_t`` and ``risk_feedback_t``) are
internal to the pipeline. An op that depends on an older op in flight takes
the older op's result by forwarding at the stage where it needs it. Two
exceptions remain: a report that names an order touched by two ops a few
cycles ahead of it, or by an insert of a duplicate ClOrdID, is held at issue
(see `Report spacing`_), and a G whose 41 names an insert in flight that
follows another insert of the key, or an op that may end it, waits until
that insert has decided.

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
     - instrument entry read, and the multiplier of the 41's instrument
   * - I+4
     - R0
     - order table read for 11
   * - I+5
     - R1
     - number record and overflow flag join, order table read for 41, tick,
       lot, collar and notional start
   * - I+6
     - R2
     - entries of 11 and 41 forwarded, leaves notional of both and fill
       notional at the 41's multiplier start
   * - I+9
     - R5
     - entries of 11 and 41 forwarded again, up to the op at W
   * - I+10
     - R6
     - the op at W applied to those entries, the op's own changes, low half
       of the gross change
   * - I+11
     - R7
     - upper half of the gross change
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

Session state (expected numbers, client epochs, stop bits, token buckets) is
read and written in L2 as a single-cycle read-modify-write, by traffic and by
``SESSION_WRITE`` alike, so the op behind always sees it. Every other state
is written at W.

Issue
~~~~~

Three sources feed the issue stage: the client op queue, the exchange op
queue and the one-entry host command slot. Traffic ops issue in completion
order across both directions. Every exchange op enters its queue with a
four-bit count of the client ops that arrived up to and including its own
cycle, and the issue stage counts the client ops it has issued. When the two
counts are equal, the exchange head is older than every waiting client op and
only it may issue. Otherwise the client head is older (or arrived in the same
cycle) and only it may issue. So a head that is held at issue holds the other
direction too. The one exception is a client op that waits for a reject
credit, which exchange ops pass. A client op never passes an older exchange
op, so the difference between the counts never exceeds the client queue's
eight entries and four bits are enough.

Each op queue holds eight ops, counting its head register, and reports space
to its framer while it holds three or fewer. The input's ``tready`` follows
that report in the same cycle, and an accepted beat reaches the queue as an op
four cycles later (two in the framer, two in the decoder). So when the report
drops, the beats of the four cycles before and of the cycle itself can still
arrive, and because beats of different sessions interleave, every one of
them can end a message. Three waiting ops plus these five fill the queue
exactly. A client queue fills this way while its head waits for a reject
credit, and the exchange queue while its head waits behind an older client op
or a report interlock. The map-record queue needs no margin of its own,
because records never outnumber the ops in the exchange queue.

For example, a 35=3 naming Q1 completes at T and a client D on Q1's account
at T+1. The refusal waits a cycle for its map record, and the D reaches its
head meanwhile, but it is the younger head and waits. The refusal issues at
T+6 and releases Q1, and the D issues at T+7 and sees the release.

A host command is an op like any other. It issues in a cycle in which no
traffic op is ready, and once it has waited eight cycles it takes the next
cycle, which delays a traffic op by one cycle at most.

The order table has one read port. A report reads 11 at R0 and 41 at R1, so
a report does not issue in the cycle right after another report. A G does
not read the order table, because the target's account, instrument and side
come with its index slot. The ClOrdID index has one copy of its RAMs per key
(11 and 41), so both keys are probed in the same cycle.

A replaced report (150=5) whose 41 names another live entry changes two
entries, which may belong to different accounts and instruments, while the
exposure unit takes one account and one instrument per op. The issue stage
therefore leaves the cycle after such a report empty, and the risk unit puts
the end of the 41 entry into that slot at R7, with the entry's own account,
instrument and side. The slot passes exposure like an op, makes no decision
and commits with the report. A report also takes its account, instrument and
side from the entry it acts on once that is resolved at R6, because the
probe's values may come from an insert in flight that is then refused.

The mover of the ClOrdID index reads in an issue cycle that it asks to be
left empty, like a background op. It gets one when no op is ready, or once it
has waited eight cycles.

Key presence and order indices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An accepted insert takes its order index from the free list at W, and an
ended entry returns its index at W. No index is taken or held in flight, so
the lack of a free index is decided from committed entries only. A returned
index goes straight into the free list's two-entry prefetch buffer when it
has room, ahead of the RAM, so the op right behind the end can take it.

Every insert (D, G or ORDER_INSERT) claims its key at the probe, but its
place is chosen only at L2, when every older op has decided. At the probe the
index stores, by tag, which of the insert's four slots and eight stash entries
are free in the table, ignoring the claims of other ops in flight. Every later
delete and commit of an older op updates those bits, so at L2, with the op at
W counted in the same cycle, they show the table exactly as the specification
counts it. The insert takes the first free slot (way 0 before way 1, slot 0
before slot 1), else the first free stash entry, and is refused as table full
when none is left. The place goes back to the index by tag, where the commit
at W writes it. To keep the lookup by tag off the decision path, the risk
unit names the insert at L1 and the index registers its bits a cycle ahead.
At L2 only the deletes and the commit of the op at W are applied, and that
op's place is the index's previous answer.

For example, with one stash entry left, a D rejected for open notional and a
valid D right behind it both see the entry free. The first is rejected at W
in the cycle in which the second is at L2, so the second takes the entry.
Likewise, when a cancel one cycle ahead ends an entry in a slot of a full
group, its delete at W frees that slot for the D behind it.

The mover does not touch the buckets of an insert whose place is still open,
and a stash entry that it empties during that time is not offered to the
insert. The answer for an insert therefore depends only on ops, and the
model, which sees no op in flight, gives the same one.

A probe of a key finds its committed slot and index (RAM words after the
decided window entries, and the stash), and the newest claim on the key by
an insert still in flight (its tag). A key inserted by an op in flight has no
place at the probe, so an op that ends it takes the place from the
inserter's record at L2, as below.

The probe takes most of its cycle, so we keep priority out of it. The
window's newest flags leave at most one entry for each slot, so the window
word of a slot is the OR of the matching entries, with no age compare. The
slot, stash and claim hits are formed side by side, and the newest claim's
place and attributes are picked without waiting for the key compares. Found
then only chooses between the committed place and the claim's. For example,
a key that is in slot 1 of way 0 and also claimed by the insert with tag 7
gives found, tentative, owner tag 7 and the place in way 0, while the same
key with no committed copy gives the claim's place.

Every claimer records at W, by tag, whether the key is present after it, at
which index and in which place (``alb_order_forward``). Every decided op also
leaves an event for each index that it inserts, updates or ends, and the last
twelve cycles of events are kept. A probe result is resolved by starting from the claim
owner's record (when a claim was found) or the committed index, and applying
the events newer than the probe. This is done at R2 for the entry prices, at
R6 for the entries a report changes, and at L2 for the duplicate check of a D
and the target of a G. So a D that follows a fill with 151=0 on its ClOrdID
by one cycle passes the duplicate check and inserts into the same slot.

When the start is the owner's record, an end that is older than the owner's
own event is not applied, because the record already counts it. This
matters when the owner took its index from the free list's prefetch buffer
right behind the end that returned it. For example, a fill with 151=0 ends
order Y at index 37 at W in cycle t-1, a D of a new key K takes 37 at W in
cycle t, and a fill of K that issued five cycles behind the D is at R6 in
cycle t. The fill must find K present at 37, although an end of 37 is among
its newer events. Writes and inserts are still applied in order, so the
entry is the newest one.

While the claim's owner is still in flight, its tag still holds the record
of the op that had the tag before it. R2 and R6 therefore start from the
committed index in that case. At L2 every older op has decided or is at W,
so the records are current there.

The R6 resolve runs a cycle early, at R5, and its result is registered. At
R5 the history holds every event up to the op at W except that op's own, so
together with it the resolve sees all the events that R6 would have, but the
op at W in the R6 cycle. R6 applies only that last event: an index compare
against the registered index, which clears the presence on an end and takes
the new entry on an update or insert of a present key. An event at R6 never
makes a key present, so an insert of another key into the index of an ended
order leaves that order absent. The one base that changes between the two
cycles is that of an owner that is at L2 when the report is at R5. It is at W
in the R6 cycle and its record is not written yet. At R5 we match the
owner's tag with the L2 op and take that op's own L2 base (the index that
becomes its index before the decision), and at R6 the owner's insert, if
any, gives the free-list head and its own entry. An owner that is at W in
the R5 cycle has not written its record yet either, so the resolve takes its
entry from the record of the op at W. ``alb_order_forward``
checks in simulation that the result equals a resolve made at R6 alone.

The change of an op's gross exposure (``d_open + d_filled``, 133 bits) is
added over two stages. R6 adds the low 66 bits and hands the sum and its
carry to R7 in ``d_gross``, which no stage reads before R7 replaces it. R7
adds the upper 67 bits with the carry, so every record in the R6 slot (the
report, its variant B and the end of a replaced 41) carries the whole sum
into L0.

Report spacing
~~~~~~~~~~~~~~

A report reads its entries at R2 and R6, and an older op's outcome is known
only at its W, so a report issued fewer than five cycles after another op on
one of its entries (a report, a host end or an insert of the key) cannot see
that op's outcome at R6. Such a report does not wait for it. It issues at
once with two variants and the issue stage leaves the cycle behind it empty.
At R6 the risk unit finds the one undecided op on the report's entries in
stages R7 to L2 and works out the report's change twice: with that op's change
applied (variant A, taken from the op's own stage record) and from decided
ops only (variant B). The report carries A in its own slot and B fills the
empty slot behind it. Exposure takes the values at L0 and the commit at L2,
so the report's slot commits only if that op committed, and the slot behind
commits only if it did not. The table and index changes of the chosen
variant are taken at the report's L2, where a per-tag commit bit of every
decided op is kept, and the order indices come from the key presence
resolved at L2, because an insert in flight has no index at R6.

Which stage holds the insert that a report's probe found only as a claim is
looked up a cycle early. At R5 the risk unit compares the probe's claim tag
with the stages R6 to L1, and registers the matches shifted by one stage,
which is where those ops are when the report reaches R6. The forwarding
takes from the same search whether each owner is still in flight then. Every op moves up
one stage a cycle, and a slot that R6 fills behind a report was empty, so the
registered matches are exact (``alb_risk`` asserts that they equal the search
at R6). This keeps the tag compares off the path from the W record and the
L2 record into R6.

For example, fill F1 of order X issues at t and fill F2 of X at t+2. At F2's
R6 (t+12) F1 is at L0. Variant A takes X with F1's leaves, variant B takes X
as before F1. F1 commits at its L2 (t+14), so F2's own slot applies
leaves(F2) minus leaves(F1) at t+16 and the slot behind applies nothing. Had
F1 been dropped as a PossDup resend, the slot behind would have applied
leaves(F2) minus the leaves of X before F1.

The price that a report needs at R2 for its leaves notional may belong to an
insert that has not decided yet. The risk unit takes it from that op's stage
by the claim tag, because the price of an entry never changes after its
insert. If the insert is refused, the key is absent and the report never uses
that leaves notional (the 41 has its own).

A report is issued on the instrument of its 11 whenever the 11 names an
entry, and it still falls back to its 41 when that entry is gone by R6. The
41 may be on another instrument with another multiplier, so the lookup keeps
a second copy of the multipliers, written with the instrument entries and
read at I+3 with the instrument of the 41's probe. The leaves notional of the
41 uses that multiplier. A report's probe may also find the old entry of a
key whose ClOrdID a D takes again in flight, on another instrument, behind an
op that ends it. The forwarding therefore keeps the multiplier that each
insert read, and at R2 an entry inserted in flight on another instrument than
the probe's takes that multiplier, while every other entry keeps the probe's.
The order multiplier gives a report \|LastPx\| x LastQty at R1, and at R5 this
is scaled by the multiplier of each entry, so at R6 the report takes the fill
notional of the entry it acts on. A host end, like a report, moves the
account, instrument and side of the entry it ends. For example, a fill 11=K 41=J whose K was a refused D on a
multiplier-50 instrument moves J's account by \|LastPx\| x LastQty x 20 when J
is on a multiplier-20 instrument.

The issue stage keeps the session,
the way-0 hash of the 11 and 41 and a variant bit of the last eight ops, and a
report still waits in these cases:

- two ops on its entries in the last four issue cycles, or one that was
  itself issued with two variants, until only one is left;
- a replaced report (150=5 with a 41), whose slot behind is already taken by
  the end of its 41 entry;
- an insert of its key one or two cycles ahead, until the lookup has said
  whether that insert's probe found the key live or claimed (two cycles after
  issue);
- an insert whose probe found the key claimed by another insert in flight,
  or live while a report or host end on the key was among the 14 ops issued
  before it, for nine cycles, because the key may then hold the old entry or
  a new one with another price. An insert that found its key live with no
  such op ahead is refused as a duplicate for certain and is ignored.

A host read or end of an order entry keeps the five-cycle distance. Reports
of one session arrive at least nine cycles apart, so in normal traffic these
waits need a backlog at the exchange input.

A G takes its target's account, instrument and side from the probe. An
insert issued within 14 cycles of another insert of its key, or of a report
or host end that names the key by 11 or 41, may leave either of two entries,
so the issue stage marks it, and a G whose 41 names a marked insert in flight
waits at issue until that insert has decided. For example, with a 150=4 whose
41 is K at t, a D that reuses K at t+1 and a G on K at t+5, the G targets the
D's entry when the cancel ended K and the old entry otherwise. This needs a
ClOrdID reused in flight and is listed among the known issues.

Forwarding of exposure and tokens
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Exposure is forwarded by account and instrument in ``alb_exposure``. State is
read at L0, the changes of ops that have decided but not landed are added at
L1, and the op one cycle ahead is still deciding, so every sum is formed with
and without its change and chosen at L2. A report's change is complete at
R6, so it joins this scheme like any other.

The sums are arranged so that no address compare and no wide select sits in
front of a 133-bit add. At L0 the change of the op ahead is added to ours
whether or not it touches the same entry. The 133-bit sums among these are
formed in parts, so that no long carry chain follows the stage registers at
L0. The low 31 bits are added with their carry out, and each of the three
34-bit parts above them is added twice, with a carry in of 0 and of 1. At L1
the carries pick the parts ahead of the address match, on the early operand,
so L1 sees the same sums as if they had been added whole. Synthesis builds an
adder only as fast as its own timing asks, and a whole 133-bit sum built that
way missed the cycle once the layout buffers were counted. Each op also forms, at its own L0,
the position of each side that it leaves to the op behind it (net plus open
buys, or open sells less net), so the position sum of the op behind adds two
operands and not three. The address matches are registered,
in one copy for every 32 bits that they steer, and pick that sum at L1 on the
operand that arrives early, while the state from the RAM is the late one. At
L2 both candidates are checked against the limits, and only the three result
bits are picked once the op ahead has decided.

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
has matched or claimed, because that op writes back to the place it found.
A probe that finds its key only as the claim of an insert in flight also
records that insert's tag. When the insert decides, the place it leaves the
key in becomes the probe's matched place, because the op takes its place
from the insert's record at L2 and would otherwise delete at a place the
mover has since emptied or refilled. A refused insert hands on its own
matched place, which already holds the place left by the insert whose claim
it found. With D1 and a duplicate D2 of K a cycle apart and a cancel of K
that finds only D2's claim, D1's slot passes to D2 when D1 commits and to the
cancel when D2 is refused a cycle later. A
level-2 move is also dropped when an entry of the stash key's buckets
changed between its two reads. A move that meets such a slot is tried again
16 cycles later.

When no occupant has room, the mover goes one level further. The occupants'
other buckets hold eight more keys, and two more reads fetch their other
buckets (two buckets of each way per read, through the two copies). The first
of these keys that has a free slot there is moved on its own, with a window
entry for its new slot and a clear of its old one, and the same stash key is
tried again at once. Its level 2 then finds the slot that was cleared. The
key's old slot must not have been written since the level-2 read.

The stash entries are tried in turn. An entry whose search found no free slot
at any level is skipped until the next delete, dropped claim or far move, so
one entry without room never holds up the others. A search that saw a free
slot held by an op in flight is tried again 16 cycles later instead. For
example, with entries 0 and 1 in the stash and no room near entry 0, the
mover marks 0, moves 1 and leaves one entry in the stash.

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
   * - wait at issue: an older op of the other direction, a report ahead on
       the table port, a host command that has waited eight cycles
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

A refusal whose 45 was looked up issues one cycle after it reaches the head of
the exchange queue at the earliest, once its map record is in the record
queue's head register (see `Refusals of forwarded orders`_). Client ops that
completed after the refusal wait with it, and older ones are not held up.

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

Refusals of forwarded orders
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An exchange 35=3 or 35=j whose 45 names a forwarded D or G ends the entry that
this D or G inserted. The RefSeqNum map hands the issue stage one record
(``ref_result_t``) for every op with ``ref_wait``, in op order. It says whether
the 45 named a D or G and gives that order's 11 with its two H3 hashes and the
client 34 as ten BCD digits. Issue keeps the records in a queue of seven
entries and a head register, like the op queues. Records never outnumber the
ops in the exchange queue, so it cannot overflow. The record is valid in the cycle
after its op left the decoder, the first cycle in which the op can be at the
head of the exchange queue, and it is in the head register a cycle later. So
the refusal waits one cycle for it, and an assertion in ``alb_issue`` fires if
it ever waits two. We tried taking the record straight from the input to save
that cycle, but the map's output then sits in front of the report interlocks
and synthesis missed the clock by 605 ps. Every refusal with
``ref_wait`` pops its record as it issues, whatever the record says.

A client op that completed after the refusal waits for it by the completion
order of `Issue`_. For example, a 35=3 naming Q1 completes at T and a client D
11=Q1 at T+1. The refusal issues at T+6 and ends Q1, and the D issues at T+7
and is checked as a new order.

When the record found an order, the refusal issues as a 150=8 report on that
order's 11 with no 41, and ``ref_end`` is set. From there on the pipeline
handles it as a report: it keeps the report spacing, can take a variant slot,
probes the 11 and reads the entry at R0 and R6 through the forwarding. Four
things differ:

- The refusal ignores inserts of its key in flight. The entry it ends was
  inserted by an order that has already left on exchange out, so an insert
  in flight is never that entry: it commits only after that entry has
  ended, or it is refused as a duplicate. The lookup therefore hands the
  refusal its key as committed, with no claim, and the issue stage does not
  hold it behind inserts of the key. Events of decided ops still apply, and
  reports and host ends of the key ahead of it still count for the report
  spacing.

- The lookup stages convert the BCD digits to binary (digit pairs, groups of
  four, the top six digits, and a last multiply-add on the way into R0).
- At R6 the end is taken only if the entry's ``origin_valid`` is set and its
  ``origin_seq`` and ``origin_epoch`` equal the record's number and epoch.
- The decision keeps the refusal's own outcome (forwarded with an admin copy),
  and the unknown-order and malformed-report counters never count it.

So the end needs an equal 34 and epoch, no abandon, and the 11 present at the decision
with every op ahead counted, like any 150=8. Its own 11, 41 and numbers are not
read.

Every order entry carries ``origin_valid``, ``origin_seq`` and
``origin_epoch``. A client D or G sets them from its own 34 and its session's
epoch when it inserts, and ORDER_INSERT clears them. A report copies the entry
whole when it updates it, so the origin stays, and it travels with the rest of
the entry through the forwarding. An end does not write the entry, but an
ended index is absent in every resolution, so we never compare its stale
origin.

The 34 alone does not name an order for good, because the client's expected
34 can go down (a SequenceReset, ``SESSION_WRITE``) or wrap, after which a new
order may repeat both the 11 and the 34 of an ended one. The session state
therefore keeps a 12-bit epoch per session beside the expected client 34,
read and written in L2 with it. Whenever the new expected value is below the
old one, from traffic or from ``SESSION_WRITE``, the epoch goes up by one. A
client op takes the epoch it read in L2 into its entry (``origin_epoch``) and
into its decision (``decision_t.epoch``). The egress writes the decision's
epoch into the message's edit marks when it pairs them, and the exchange-out
editor reports it with the number (``o_sent_epoch``), so the map entry of a D
or G holds the epoch that its order entry holds. The record hands it to
issue, and the lookup stages carry it beside the converted 34 to R0
(``ref_epoch``).

The epoch of an entry is set only in L2, so an insert that has not decided
yet carries none. That never matters for the named order, which decided
before it left on exchange out and so before its refusal arrived. When a
refusal's probe finds its 11 only as a claim in flight, the claim is a later
order, and R6 takes the key as absent for that refusal.

For example, D 11=Q1 34=500 is forwarded and inserts Q1 with origin 500. A
150=4 ends it, and D 11=Q1 34=600 inserts a new Q1, which may take the same
order index. A 35=3 naming the first D that issues two cycles behind the
second D finds Q1 only as a claim and changes nothing. Issued after the
second D has decided, it reads the new entry through the forwarding, finds
origin 600 and changes nothing either. A
35=3 naming the second D ends it like a 150=8 would. Had a SequenceReset set
the expected 34 back to 500 before the second D, that D would repeat 34=500
with the next epoch, and the refusal of the first D would still change
nothing.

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

The 32 descriptors wait behind the RAM wrapper (six register-file macros on
ASAP7) rather than in registers. The wrapper has one cycle of read latency,
so the writer reads the slot that will be the head after this cycle's pop,
and a descriptor pushed into that very slot is taken from a bypass register
for its first cycle. A descriptor is therefore visible to the egress one cycle
after its push, as before. Only client orders need their ClOrdID in the
marks (the RefSeqNum map keeps it for exchange out), so the exchange
direction's hold buffer clears it and the order mark at its input, and
synthesis drops those bits from everything it stores.

Abandoned messages
~~~~~~~~~~~~~~~~~~

The writer abandons a message only when fewer than 32 pages are free, no
ended message holds pages (counted from the descriptor push until the egress
frees them), and no beat or flush is in its stage that cycle.
``alb_hold_largest`` names the session with the most unfinished bytes, ties
going to the lowest session. Its answer is two cycles old, so the writer
skips it when a beat of that session came in those two cycles, because that
beat may have ended the measured message and started a small one. It also
checks that the message is still open and not yet dropped. The writer hands
that message's whole chain to the free list in one go, zeroes its byte and
page counts and sets its drop bit, so the rest of the message is not stored.

Nothing flows back from the writer to the decoder or the converter, so the
rest of an abandoned message is parsed as usual and its op and number record
complete with every captured field. At its end the writer queues a descriptor
with ``overflow`` set, length 0 and no pages, and raises the overflow flag
that ``alb_risk`` reads with the op. When the message also turns out garbled,
the descriptor carries ``garbled`` as well, makes no op and no flag, and the
egress discards it without a decision like any garbled message. A new message
that starts at a tag-8 field inside an abandoned one gets the constant ``8=``
from the writer, not bytes of the dropped message. A message that finds no
spare page is dropped the same way but keeps the pages it already has, which
the egress frees at pairing. The in-flight margin makes that case
unreachable, and an assertion in the writer checks it.

The egress pairs every descriptor that is not garbled with exactly one
decision, overflowed ones included, in message-end order. ``alb_risk`` sends
one decision per op and each op carries its message's overflow flag, so the
two queues stay in step, and an assertion checks that the paired decision has
the descriptor's session. No line is read ahead for an overflowed descriptor.
The decision queue holds 64, more than the 32 descriptors of the writer's
queue and the 8 slots that can wait for decisions.

For an overflowed descriptor the egress looks only at the action. With
``ACT_ADMIN`` the slot keeps the record in place of the message's first line
and waits for the admin port like any admin copy. Pairing never waits for the
admin port. A slot decided for an admin copy or a record is marked and
pairing goes on, and the admin engine takes the oldest marked slot whenever
it is idle. Only when all 8 slots wait does the egress stop taking
descriptors. The record's header beat carries cause 4 (``ADM_ABANDONED``),
the direction, the session and a length of 8. The one data beat carries the
decision's ``seq`` in bits 31:0 and its ``msg_type_str`` in bits 47:32, with
``tlast``. Every other action (the PossDup drop and the overflow reject, both
``ACT_DISCARD``) only frees the descriptor's pages, if it has any. The host
unit's admin queue drops a record that does not fit and counts it, as it does
for a copied message, and ``alb_risk`` counts the copy and the overflow when
it decides.

For example, session 5's D with 34=812 is abandoned, and the pipeline finds a
gap because 34=810 is expected. The admin queue receives the header
``0x0000_0008_0005_0004`` and then ``0x0000_0044_0000_032C``, where 0x44 is
``D`` and 0x32C is 812.

On exchange out the scheduler sends quanta of one stored line (four beats
before editing) and serves them by deadline, so that a short order is not
held up by the long messages of other sessions. ``alb_hold_sched`` chooses
the quanta, cuts in, counts the beats that the editor adds and holds the
output register. ``alb_hold_sched_open`` keeps the open messages, their keys,
the comparison tree, the line buffer and the pages of finished messages.

Deadlines
~~~~~~~~~

Every message gets its deadline when the writer queues its descriptor, five
cycles after its last input beat and well before its decision. A free-running
13-bit cycle count in ``alb_hold_editor`` is shared by the writer and the
scheduler, and the descriptor carries the cycle by which the message's first
beat must leave the scheduler (``deadline``). That is the last input beat plus
28, less the four cycles from the scheduler's output register to the port, so
the writer stamps its own cycle plus 19. Deadlines are compared modulo 8,192.
A backlog of 24 messages of 129 beats leaves the last one about 3,100 cycles
late, well inside the half range of 4,096, so the order of late messages is
kept. Only a stall of exchange out of more than 4,000 cycles blurs it for a
while, which costs latency but loses nothing.

The egress keeps the descriptors of waiting messages in its slots from about
three cycles after their end. For every session its follower logic
(``alb_hold_egress_follow``) registers the deadline of
its oldest slot that may still be forwarded (decided for forwarding or not
decided yet), or of the descriptor at the head of the writer's queue when no
slot of that session waits. That message is the follower of the session's
open message, if any, and it is the only message behind the open one that the
scheduler looks at. With the message that it offers, the egress also says
whether a later message of the same session waits, and gives the offered
message's effective deadline (below), which it registers for every slot so
that the offer only selects it. Note that a follower is seen only once it sits in a slot
or at the head of the writer's queue. While more than 8 messages wait for the
output, a follower further back is not seen, and its predecessor is not
urgent until it is.

The egress offers only messages whose session has nothing open, the oldest
first, so an offer never waits for its own session. Descriptors are queued in
message-end order, so the oldest offer is also the one with the earliest
deadline. A host message likewise starts only on a session with nothing open,
and no message is offered on a session while a host message is open on it,
so every session has at most one message in progress on exchange out.

A host message also waits while a message of its session sits in a slot,
decided or not (``o_wanted``), since that message completed first and the
ideal schedule sends it first. A descriptor reaches its slot a few cycles
after the writer took the message's last beat, so the host message also
waits while the writer streams a segment of its session and for 7 cycles
after (``host_quiet_r``), which also makes every host message wait 8 cycles
at the head of its queue. The scheduler registers the result
(``host_behind_r``) and counts the cycles that the host message waits at
the head, and among them the cycles it waits for the slots. After 511 of
the latter it is overdue (``host_overdue_r``) until its last beat: it no
longer waits for the slots, and the offered message of its session is
neither picked nor cut in. After 511 cycles at the head for any reason it is
aged (``host_aged_r``), and its quanta rank above the offered new message.
Without these a session whose messages never drain, or new messages of
other sessions, which rank above host messages, could hold a host message
for good. The two counts are kept apart so that a host message that the
pick order held still waits for an order of its session decided just
before it would start. A message behind 8 others, which has
no slot, is not seen, and neither is one whose last beat is the first of a
new segment of its session and reaches the writer after the pick.

The egress chooses its offer from the busy sessions as they stood at the
start of the cycle, so that the scheduler's ``o_busy`` does not run through
the egress's age order and descriptor mux into the scheduler's pick in one
cycle. The egress registers ``o_busy``, marks the session of an offer taken in
the cycle as busy, and clears the sessions that the scheduler frees at the
edge (``o_freeing``). The scheduler knows those a cycle ahead from its
registers: an open message whose last line was picked closes its context at
the next edge, and the one-line guard ends on its last count. The registered
vector therefore matches the scheduler's busy sessions in nearly every cycle.
Only ``o_new_valid`` reads ``o_busy`` in the cycle, and it withholds an offer
whose session became busy in that cycle, so no message is offered to a busy
session.

For example, session 3's message has its last line picked at cycle 300. Its
context closes at the edge after 301, where ``o_freeing`` names session 3, so
its follower is chosen and offered at 302, the first cycle in which the
scheduler counts the session as free. A session that a host message or a
quantum put aside by a cut-in makes busy or frees is seen a cycle late. It is
then chosen a cycle late, or chosen and withheld for a cycle, which delays a
younger message of another session by that cycle.

Choosing the next quantum
~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler keeps at most one open (started) message per session. A
message with a follower is urgent, because it must be out of the way before
the follower's deadline. Its key is the follower's deadline less its own
remaining beats and one cycle for the hand-over. Among the others, the message
of the session streaming in comes first, then the oldest. The keys of all
sessions are registered each cycle and go through ``alb_hold_largest``, a
comparison tree registered after its third level, so the tree's answer is
three cycles old.

One line is read ahead into a buffer. The read goes to the session of the
current run (below), else to the tree's choice when that is urgent, else to
the message started last, else to the tree's choice, and when none of these
is open, to a stand-in chosen a cycle earlier (a session with a message
waiting, the one streaming in, or the next open one after the last served).
The choice depends on registers only, so the pick merely enables the read.
The buffer also registers the line's bytes left, so the pick looks up no
context. A buffered line of another session is dropped when a run starts or
an urgent message appears, and a line's context advances only when the line
is used, so a drop costs a read and nothing else. The read may go in the same
cycle as the line before it is taken or dropped, and the buffer is full again
three cycles later, while a full quantum takes four. A message whose last
line has been taken no longer counts for the choice, so the read goes to
another session. A new message picked while the buffer is idle reads its
second line in the cycle of the pick, with the address from the offer, so
that the line is in when its first quantum ends.

A run is a message that goes on to its end. It starts when a new message
with a follower is picked or cuts in, or when an urgent buffered line is
picked, unless an earlier key is open (below), and while it lasts only its
own lines are picked, so its key is frozen in effect. At the end of every quantum the scheduler picks, in this
order:

#. the rest of the first line of a message that has just cut in, or nothing
   until it is buffered;
#. during a run, a quantum put aside by a cut-in, then the run's buffered
   line, or nothing until it arrives;
#. a quantum put aside by a cut-in;
#. the buffered line of a message that was denied its run, once the
   hand-over is done, which starts the run when the line is urgent;
#. the first quantum of an aged host message (above), then its next quanta;
#. the first quantum of the offered new message, unless it yields (below);
#. the buffered line, when it is urgent;
#. the first quantum of a host message, then its next quanta;
#. any other buffered line.

A run holds exchange out for the whole message, so a new message must not
start one ahead of an urgent message that is due first. Worse, a long
message with a follower that has started at all ranks by its follower's
deadline less its own beats, which is often far earlier than its own
deadline, so once started it passes every older urgent message for good.
The ideal schedule ranks a message that has not started by its own
deadline, so the scheduler compares the offered message's own deadline
with the earliest key of the urgent open messages of other sessions than
the run's. It takes that key from two places:

- the line that is buffered or being read (``lead_urgent_r``,
  ``lead_latest_r``), loaded from the read's own target in the cycle the
  read is issued and refreshed every cycle after that;
- the comparison tree's choice, which leaves the run's own session out
  while a run is on, with its key of the cycle (``first_urgent_r``,
  ``first_latest_r``). The choice is three cycles old, so a message that
  became urgent since, or whose key has since passed the chosen one's, is
  not seen for those cycles.

When one of these keys is earlier than the offered message's deadline, we
say the line is ahead. Then a new message with a follower:

- does not cut in (below), unless a stalled beat already owes it the cut;
- when longer than one line, yields: it is not picked, whether or not the
  urgent line is buffered yet and whether or not a hand-over is waiting. A
  buffered line takes the quantum without a run, and with none buffered
  the pick falls to host messages, any other buffered line, or nothing
  until the urgent line arrives. At the next boundary the offer is
  compared again with the keys, which have grown by the beats sent, so the
  urgent message goes on only while it is due first, much as in the ideal
  schedule.

A new message without a follower is picked and cuts in, because
its key does not drop when it starts. The hand-over's own follower does not
yield, so it still gets the next quantum (below).

A new message picked or cutting in while a line is ahead starts no run,
and a message that cut in without a run does not start one with the rest
of its first line either. An urgent buffered line starts no run while the
tree's choice of another session has an earlier key than the line's own.
It still takes its quantum, and the next read goes to the tree's choice.

For example, session 7's order A cut into session 6's run with its first
beat, and its follower B makes its key 6717. Session 0's 400-byte order W,
due at 6749 and with a follower, is offered while session 6's run ends. A
is ahead of W, so W does not cut in for its own deadline and yields at the
boundary. A's line is read as the tree's choice and taken quantum by
quantum, session 6's follower takes its quantum from the hand-over, and A's
key passes 6749 only after its last beat. B then gets the next quantum
from the hand-over, and W starts after it.

The last beat of a quantum that does not end its message waits in the
scheduler while nothing is picked, and it leaves with ``tlast`` only when the
pick is of another session. At the end of a message's first quantum the next
line is often not buffered yet, and without the wait the message would leave
as several segments of its own session. A cut-in releases the waiting beat
(below).

The beat does not wait once the buffer is reading its own message's next line,
which then arrives in the next cycle. It leaves without ``tlast``, and that
line is picked first and kept in the buffer, like the rest of a cut's first
line. Writes to the hold RAM come ahead of the scheduler's reads, so at line
rate on the input about one read in four is a cycle late, and waiting for the
pick there would cost the output a cycle each time.

When a message ends, its session's follower is offered only some cycles
later, once the session is free, and it is often past due by then. A message
of another session that started a run in those cycles would keep it waiting
to the run's end. So when the last line of a message with a follower is
picked, the scheduler keeps the session and the follower's deadline (the
hand-over) until the follower is taken or leaves. Meanwhile a new message due
after the follower starts no run, and neither does an urgent buffered line
once the follower is past due, so the follower gets the next quantum. A new
message that was denied its run in this way is noted, and once the hand-over
is done its line goes ahead of other open and new messages and starts its
run.

For example, session 3's order ends at cycle 200 and its follower is due at
198. Session 9's order, due at 230 and with a follower of its own, is picked
at 201. It takes one quantum without a run, session 3's follower is offered
at 203 and picked at the end of that quantum, and session 9's order starts
its run at the boundary after that.

Cut-in
~~~~~~

A new message cannot always wait for the end of the current quantum. Its
effective deadline is its own, or, when a later message of its session is
waiting, that one's deadline less its own beats and one cycle, whichever is
earlier. Waiting costs the beats left in the current quantum, the beats that
the editor will still add (below), and a whole quantum plus one when a run
waits for its next line. When waiting would miss the effective deadline, the
new message's first beat leaves in the same cycle as the offer, in place of
the current quantum's next beat, even when that was its last. A message
already past its effective deadline does not cut in, because that would only
split the quantum in progress, so it waits for the next quantum boundary. The
exception is a message that would then miss its own deadline, which it can
still meet, while no run is on. Nor does a message cut into a quantum of its
own session, or into a message whose first beat has not left, because that
one was picked by deadline, and a message with a follower does not cut in
while an urgent line is ahead of it (above). A message whose last quantum is in progress no
longer counts as busy, so the next message of its session can be offered
while that quantum runs.

The beat in the output register ends its segment at the cut. A stalled beat
is never changed, so a cut that needs to end a stalled beat's segment waits
a cycle. A beat that stalls in the cycle it is marked owes the cut: the egress
keeps offering the same message until the beat leaves, and the cut goes then,
also when the message has passed its deadline meanwhile. A beat that has
already left without ``tlast`` cannot be changed either, so the cut waits
while the rest of that beat's quantum, or the rest of a cut's first line,
is owed. For the same reason a waiting last beat (above) leaves first, with
``tlast``, and the cut is then owed in the same way and goes in the next
cycle.

The rest of the new message's first line goes into the line buffer, in place
of whatever was there, unless a run of another session holds the buffer. The
line quantum that the cut interrupts is put aside, and the rest of the first
line follows the cut beat without a gap, in the same segment. Nothing else is
picked before it, and the line is never dropped from the buffer. The quantum
put aside resumes right after that line, also when the cut-in starts a run,
and its session counts as busy until then, because its last line may already
have closed the session's context.

The cut beat is a segment of its own only where another session's beat comes
next. That happens when the cut goes into a run of another session, which
puts nothing aside and goes on after the single beat, and when the
interrupted quantum is a host message's or a quantum is already put aside,
because that quantum then goes on after the cut beat. A second message can cut
in while the first one's rest is still in the buffer in the latter case. Its
rest then takes the buffer, and the first message's rest is read again later
from its context, which still points at beat 1 of its first line.

A segment therefore ends only at the end of a message and where the output
switches to another session. The editor may add beats to a segment where 9
or 34 change length.

Added beats
~~~~~~~~~~~

The editor rewrites 34 with the session's outbound counter, 9 with the new
body length and 10 with the new checksum. It removes the old digits of 9 and
34 from the beats that hold them and places the new digits in the beat of
the first old digit, and it adds a beat to a segment for every 8 bytes that
the segment gains. The three digits of 10 go back into the lanes of the old
three, so 10 moves no byte between beats. It holds the scheduler for a cycle per added beat, about
three cycles after the segment's last beat leaves the scheduler, so the
scheduler keeps the count with the segment rather than the quantum.

The count is exact. The editor's counters give the scheduler the number of
digits of every session's next outbound 34 (``o_seq_digits``, registered).
When a message starts, the scheduler works out the new lengths of 34 and 9
as the editor will, and from the offsets in the marks it gives every beat of
a line the bytes that the beat gains (``line_grow``). These can be negative.
The open message keeps the offsets and lengths of 9 and 34
(``edit_fields_t``) and its line index, so a line read later is counted the
same way, whether 34 lies in the first line or further on.

Every beat adds its bytes to its segment as it enters the output register.
When the segment ends the scheduler turns its bytes G into beats. A segment
whose last beat holds b stored bytes takes ceil((b + G) / 8) - 1 added beats,
so a segment that ends inside a message (b = 8) takes ceil(G / 8). A segment
that shrinks takes none, and it costs no cycle either, because the editor
takes one stored beat a cycle whatever it emits. A segment also ends when a
cut-in marks the beat in the output register, even when the output stalls
and the cut itself waits. A message whose first beat would gain bytes never
cuts in, so a cut beat that ends a segment of its own never has added beats,
and one that does not adds nothing to its segment. With FIX 4.4 the first digit of 9 is at byte 12, so
this never happens.

For example, an order with ``9=95`` and ``34=5`` against an outbound counter
at 1,000,000,000 leaves with ``9=104`` and a ten-digit 34, ten bytes longer,
so its first line of four beats takes six on exchange out. When the same
order has its 34 past the first 32 bytes and each line is a segment of its
own, its first line takes five beats and the line that holds the 34 takes
six.

A host command that writes a session's outbound counter between a message's
start and the editor's read of the counter, four cycles at most, makes that
one message's count wrong by the change in digits. Only the count is wrong,
and it times the scheduler's choices alone, so every byte stays right
(``out_seq_race``).

A message of one line frees its session when it is picked, before the editor
has advanced the session's counter. Its session therefore stays busy until
three cycles after the editor takes its first beat, so the next message of
the session is counted from the advanced counter.

When the segment ends, its count moves through two registers, matching the
editor's delay, and then runs down by one a cycle while the editor adds the
beats. Waiting costs the added beats of the open segment, counting the rest
of the quantum in progress, the two registers and what is left of the count
that runs down.

First-byte budget
~~~~~~~~~~~~~~~~~

The cycles below run from the last input beat of a message to its first beat
on exchange out, for a message whose session has nothing before it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - decision (front end and decision pipeline), measured
     - 18 to 21, target 24
   * - egress pairing and offer (same cycle as the decision)
     - 0
   * - wait for the end of the current quantum and the editor's added
       beats, or a cut-in
     - 0 to 3
   * - scheduler output register
     - 1
   * - editor and output register
     - 3
   * - first byte total
     - 22 to 28

The scheduler waits only while the new message's deadline allows it, so the
total stays at 28 whenever the first beat can leave by its deadline at all,
unless an urgent message of another session is due before it and the new
message has a follower, which then waits as it does in the ideal schedule. A
cut-in leaves in the decision cycle, so that holds for decisions up to cycle
23. Two messages decided in the same few cycles share this slack, because the
egress offers one at a time.

The follower and key path runs beside this one and is not on the first-byte
path:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - last input beat to the writer's descriptor, deadline stamped
     - 5
   * - descriptor at the head of the writer's queue, follower register in the
       egress
     - 2
   * - key register in the scheduler
     - 1
   * - comparison tree
     - 2
   * - line read into the buffer
     - 3 to 4

So the key of an open message reflects its follower about eight cycles after
the follower's last input beat, the tree names it two cycles later and its
line is buffered three or four cycles after that. These delays, the quantum
granularity and the four cycles to the port make up the pipeline allowance
that the specification adds to the ideal schedule.

An editor takes ``edit_beat_t`` streams. The descriptor on the first beat of
a message gives the session, whether to renumber, and the edit marks. When it
renumbers, the editor writes the session's next outbound 34, sets 9 to the old
BodyLength plus the change in the length of 34, and recomputes 10 over the
bytes it emits. On client out a fourth field, the first 45 of an exchange
refusal, takes the client's own 34 when the RefSeqNum map found it, and 9
grows by the change in its length as well. The packer fills anchors in field
order, so ``EDIT_SEQ`` and ``EDIT_REF`` name the first and the second of 34
and 45 in the message, and the editor swaps their digits when 45 comes
first. A beat that holds both takes one extra pass, which costs a cycle on
client out, where no latency target applies.

The new 10 takes exactly the lanes of the old one. When the old digits
straddle two beats, each beat has a checksum anchor and its lane classes
name the digits it owns (``checksum_digits``), and the packer inserts only
those. Both beats carry the same checksum, because no byte after the first
old digit is summed. Placing all three digits at the first old digit would
move up to two bytes into the stored line of that digit. A segment that
ends with that line would then stop one byte short of its quantum on the
port and leave the final SOH for a later one-byte segment. For example, a
131-byte message has its old digits at bytes 127 to 129, so the beat of
bytes 120 to 127 places the first new digit and the last beat places the
other two before the SOH.

Each editor keeps its per-session state in two ``alb_ram_1r1w`` register
files. One holds the message context (renumber flag, beat index, edit
positions, the lane classes of the next beat and the running checksum) and is
written a cycle after every beat. The other holds the new digits of 34, 9 and
45 with their digit checksum, written by the last preparation cycle. Because
the read takes a cycle, both are read a cycle before the beat, at the session
that the source names for its next beat (``i_next_session``), or at the
stalled beat's own session. On exchange out the scheduler gives the session
of the beat it loads into its output register. On client out the merger
passes whole messages, so every beat after the first belongs to the session
of the beat before it. A first beat takes its context from the descriptor
and needs no read. The context written in the cycle before the beat, and the
one written in the cycle of its read, are forwarded from the write-back
registers, and so is a digit write in the cycle of the read. The counters of
34 stay in flip-flops, because the first beat of a message on client out is
not known a cycle ahead. Client out stores 147 bits of context and 115 of
digits per session, and exchange out, which has no 45, 119 and 71.

RefSeqNum map
-------------

``alb_refseq_map`` keeps the last 16 numbers that each session sent on
exchange out. It is one ``alb_ram_1r1w`` of ``SESSIONS`` x 16 entries, each
holding the outbound number, whether the message came from a client, that
client's own 34 and, for a client D or G, its ClOrdID (``order`` and
``cl_ord_id``) with its session epoch. The numbers are kept as ten BCD
digits, because the editor counters and the decoder both work in BCD. An
entry is 255 bits, so at 64 sessions the map is 1,024 x 255 bits in 32
register-file macros. The slot of a number n is n mod 16,
which in BCD is (d0 + 10 d1 + 4 d2 + 8 d3) mod 16, since every higher power of
ten is a multiple of 16. The map is cleared by its own sweep of ``SESSIONS`` x
16 cycles, which ends well inside the lookup's sweep.

The exchange-out editor keeps the number of every renumbered message in a
four-entry queue until the message's first beat is accepted on exchange out,
and reports it in that cycle (``o_sent_*``). The packer marks that beat, which
is the next one to leave after the message's first input beat, since a message
always starts with the packer buffer empty. The map registers the report and
writes slot n mod 16 of the session a cycle later. Host messages without the
renumber bit take no number and write nothing. The client's 34 comes from the
edit marks, where the decoder leaves the low ten digits of every message's 34
(``seq_text``) and sets ``from_client``. At the end of a clean client D or G
the decoder also sets ``order`` and copies the op's 11 into ``cl_ord_id``.
These 161 bits ride with the message like the 34 does, and the editor reports
them with the number (``o_sent_order``, ``o_sent_cl_ord_id``). The map keeps
them only for client messages.

Beside every exchange op the decoder sends a ``ref_op_t`` with the first 45 as
ten BCD digits and ``ref_ok``, which is set for a 35=3 or 35=j whose 45 holds
only digits, at most 32 of them, and converts below 2^32. The op also carries
``ref_ok`` as ``ref_wait``. The map reads the slot of that 45 in the cycle the
op leaves the decoder, four cycles after the last beat was accepted on exchange
in, and compares the next cycle. The address comes from the decoder's output
registers. A write to the word being read in the same cycle returns the old
word, so a refusal accepted at cycle T sees exactly the messages accepted on
exchange out up to cycle T + 2, the figure that the specification gives. For
example, a first beat accepted at cycle s is written at s + 1 and is seen by
an op that leaves the decoder at s + 2, but not by one that leaves at s + 1.

Exchange in's hold beats and session flushes pass one register stage in the
map on their way to the hold writer. The message end leaves that stage in the
cycle the compare is done, so ``ref_found`` and ``ref_text`` go straight into
its marks and ride with the message through the writer, the egress and the
merger to the client-out editor. Nothing waits in a table, so no number of
later messages can separate a refusal from its result. The stage delays the
writer's view of exchange in by one cycle. The writer's overflow flag of a
message still reaches the risk unit before the op needs it, which the risk
unit asserts. Counter 28 counts a refusal as the merger takes the first beat
of its message not found, so a refusal that is dropped as PossDup or diverted
as a sequence gap is not counted.

For example, the client sends a D with 34=12 on session 3 and it leaves as
34=7000. The editor reports 7000 and the map writes slot 8 of session 3 with
{7000, client, 12}. The exchange answers 35=3 with 45=7000, and the op reads
slot 8 and finds 7000 from a client, so the refusal's marks carry {found, 12}.
On client out the editor removes the four digits of 7000, inserts 12 and
lowers 9 by two. A 45 of 6984 reads the same slot, finds 7000, and the refusal
leaves unchanged and is counted.

The map also hands issue one record (``ref_result_t``) for every op with
``ref_ok``, in the cycle after the op leaves the decoder. The record is not
registered in the map. It is formed from the compare and the RAM's read data,
and issue registers it. So a refusal that leaves the decoder at cycle c issues
at c + 2 at the earliest, one cycle after it can first be at the head of its
queue. When the 45 names a forwarded D or G, the record has
``found_order`` set and carries that order's ClOrdID, its two order hashes and
the client's 34. We compute the hashes in the map from the key {session,
ClOrdID}, exactly as the decoder hashes a client op of the same session, so
issue can probe the order without a hash of its own. Every other record is all
zeros. In the example above the map's entry is {7000, client, 12, D, its 11},
and the 35=3 gives issue a record {found_order, that 11, its hashes, 12}.

Host unit
---------

The host unit holds the registers and the command mailbox. A command is
broadcast on ``host_cmd_t`` and exactly one unit answers. It also holds the
reject queue and report generator, the client-out merger, the admin queue and
the host transmit queue, which finds 9, 34 and 10 in each host message to
build its descriptor.

Client out leaves the client-out editor through ``alb_host_copy``, which
shows each beat on ``m_client`` and ``m_copy`` together. Two flags record
which port has taken the beat, and the editor gets its ready only when both
have, so the copy needs no buffer and client out waits for the host.
The fork samples CONTROL[1] when a message's first beat is offered and keeps
it to that message's ``tlast``. While it is clear the copy port takes no part
in the handshake, so a host that has switched the copy off never holds up
client out.

Counters
--------

Every unit drives a vector of one-cycle increment pulses indexed by
``counter_e``. Each counter has one owning unit instance, so the top merges
the vectors with an OR. The discarded-byte counters take a byte count from
each decoder instead.
