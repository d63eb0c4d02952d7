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

The issue stage, the cuckoo tables and the instrument entries are in
``alb_lookup``. The order table, exposure state, checks and decisions are in
``alb_risk``. The records between them (``issue_t`` and ``risk_feedback_t``)
are internal to the pipeline.

The number record and the overflow flag of an op are read from per-direction
FIFOs in ``alb_risk``. The pipeline reads them no earlier than six cycles
after the op left the decoder, which covers the converter's five.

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

Client out leaves the client-out editor through ``alb_host_copy``, which
shows each beat on ``m_client`` and ``m_copy`` together. Two flags record
which port has taken the beat, and the editor gets its ready only when both
have, so the copy needs no buffer and client out waits for the host.

Counters
--------

Every unit drives a vector of one-cycle increment pulses indexed by
``counter_e``. Each counter has one owning unit instance, so the top merges
the vectors with an OR. The discarded-byte counters take a byte count from
each decoder instead.
