Albireo-PTR interface specification
===================================

Albireo-PTR is an inline pre-trade risk gate for FIX 4.4 order flow. It sits
between client strategies and an exchange on one 25 Gb/s TCP port pair, on one
clock of 390.625 MHz. Client orders arrive on client in, are checked against
per-instrument, per-account and per-session limits, and leave on exchange out
with three fields rewritten, or are answered with a reject report on client
out. Execution reports from the exchange update the gate's exposure and are
passed to the client, renumbered the same way. The host configures the tables
and limits over AXI4-Lite and runs the FIX session layer through two streams.

This document specifies everything that is seen at the ports and registers.
The testbench and the reference model are written from it.

A worked example
----------------

With SOH shown as ``|``, a client sends this on session 3::

  8=FIX.4.4|9=..|35=D|34=812|49=DESK7|56=XCHG|11=A91|1=ACC3|55=ESZ6|54=1|38=40|40=2|44=6012.25|10=..|

ESZ6 has a tick of 0.25 and a collar of 150 basis points around 6010.00. The
order passes, so it leaves on exchange out unchanged except for three fields:
34 takes the gate's next outbound number for session 3, and 9 and 10 are
recomputed. The same order with ``44=6012.30`` never reaches the exchange.
The client receives a 35=8 report with 39=8 and 150=8, its ClOrdID, the
OrdRejReason (103) of the failed check and a text in 58. ``44=6012.2500000000``
passes, because the extra digits are zero, and ``44=6012.2500000001`` is
rejected as off-tick, never rounded.

Parameters and fixed limits
---------------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``SESSIONS``
     - 64
     - 8 to 64
     - session IDs 0 to SESSIONS-1
   * - ``ORDERS``
     - 8192
     - 1024 to 8192, power of two
     - open-order table entries
   * - ``INSTRUMENTS``
     - 4096
     - 256 to 4096, power of two
     - instrument entries
   * - ``PRICE_SCALE``
     - 9
     - 4 to 9
     - fractional digits of a price

There are 256 accounts. A message is at most 1,024 bytes. ClOrdID and
OrigClOrdID are at most 20 characters, Symbol and Account at most 16, and a
numeric value at most 32 characters.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Representation
   * - price (44, 31)
     - signed 64-bit integer, value x 10^PRICE_SCALE
   * - quantity (38, 32, 151)
     - unsigned 48-bit integer, value x 10^4
   * - sequence number (34, 36)
     - unsigned 32-bit integer
   * - contract multiplier
     - unsigned 16-bit integer
   * - notional
     - unsigned 128-bit integer, \|price\| x quantity x multiplier, at
       10^-(PRICE_SCALE+4)
   * - net position, open buy and sell quantity
     - signed 64-bit, in quantity units

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_clk``
     - in
     - the only clock, 390.625 MHz
   * - ``i_rst_n``
     - in
     - synchronous active-low reset
   * - ``s_client_*``
     - AXI4-Stream in
     - client in: ``tdata`` 64, ``tkeep`` 8, ``tlast``, ``tuser`` 6 (session)
   * - ``m_exchange_*``
     - AXI4-Stream out
     - exchange out, same fields
   * - ``s_exchange_*``
     - AXI4-Stream in
     - exchange in, same fields
   * - ``m_client_*``
     - AXI4-Stream out
     - client out, same fields
   * - ``m_copy_*``
     - AXI4-Stream out
     - copy of client out to the host while CONTROL[1] is set, same fields
   * - ``m_admin_*``
     - AXI4-Stream out
     - admin queue: ``tdata`` 64, ``tkeep`` 8, ``tlast``
   * - ``s_host_*``
     - AXI4-Stream in
     - host transmit queue: ``tdata`` 64, ``tkeep`` 8, ``tlast``
   * - ``s_axil_*``
     - AXI4-Lite slave
     - 16-bit address, 32-bit data, registers and tables
   * - ``o_irq``
     - out
     - level interrupt, admin queue not empty

Byte 0 of a beat is ``tdata[7:0]`` and comes first in the byte stream.

Session streams
~~~~~~~~~~~~~~~

Each of the four traffic ports carries in-order TCP payload of up to 64
sessions. A segment is the beats up to and including one with ``tlast``.
Every beat of a segment carries the same session in ``tuser``, its ``tkeep``
is contiguous from byte 0, and only the ``tlast`` beat may be partial.
Session ``i`` on client in and session ``i`` on exchange in are the two halves
of one FIX session pair, and the gate's own messages for that pair leave on
session ``i`` of the outputs.

An input beat is dropped and counted (bad beats) when its session is
``SESSIONS`` or more, when its ``tkeep`` is zero or not contiguous from byte
0, or when it is partial without ``tlast``. The bytes around it are then
parsed as if it had never arrived, which normally garbles the message.

Outputs emit whole messages per session, in order. A segment on an output
ends at the end of a message or where the output switches to another session,
and nowhere else. On exchange out, messages of different sessions interleave
in quanta of 32 stored bytes (four beats before editing). Renumbering changes
the length of a quantum, so a segment that ends inside a message holds whole
quanta of four beats, plus one beat for every started 8 bytes that 9 and 34
gain in them or less one for every whole 8 bytes that they lose, except next
to a cut-in. A new message whose first beat could not wait for the end of the
current quantum within its first-byte target, and is not past that target
already, cuts in. Its first beat takes the place of the next beat of the
quantum in progress, which ends its segment there. The rest of the new
message's first 32 bytes follows at once in the same segment, or after beats
of other sessions, and then the first beat is a segment of its own. So a
segment that ends inside a message next to a cut-in can hold any number of
beats. On client out, messages are never interleaved.

Client-out copy
~~~~~~~~~~~~~~~

While CONTROL[1] (COPY_ENABLE) is set, every beat that leaves on client out
also leaves on ``m_copy``, with the same ``tdata``, ``tkeep``, ``tlast`` and
``tuser``, so the host sees every message sent to the client with its final
34, 9 and 10. This is how the host answers a client's ResendRequest with the
gate's own reports and rejects. COPY_ENABLE is set after reset.

The two ports show one beat at a time and each takes it under its own
handshake. When both ``tready`` are high the beat leaves on both in the same
cycle. Otherwise the port that has taken it holds ``tvalid`` low until the
other has taken it too, and only then does the next beat appear on both.
Nothing is buffered between them, so neither port is ever more than one beat
ahead of the other and no copy is dropped. Note that while COPY_ENABLE is set,
a host that does not read ``m_copy`` stalls client out after one beat, and
behind client out both inputs. The host must read ``m_copy`` independently of
its writes to ``s_host``, because a host message bound for client out waits
for ``m_copy`` too. A host that cannot read the copy for a while clears
COPY_ENABLE first.

While COPY_ENABLE is clear, ``m_copy_tvalid`` stays low and client out never
waits for ``m_copy``.

The copy is switched between whole messages. Every segment on client out is
one whole message, and the bit is sampled in the cycle in which the first
beat of a message is first offered on client out (``m_client_tvalid`` high
for it). That message is then copied whole or not at all, whatever the bit
does before its last beat has left. A write to CONTROL is answered (``bvalid``)
in the first cycle in which the new value is sampled, so every message whose
first beat is offered from that cycle on follows the new value.

For example, when the host clears COPY_ENABLE while client out is in the
middle of a 12-beat message, ``m_copy`` still carries the rest of that message
up to its ``tlast``, waiting for the host as before, and nothing after it. A
message whose first beat was offered but not yet taken when the write was
answered is also copied whole. Once the host holds no partial message from
``m_copy`` after the write response and ``m_copy_tvalid`` is low, nothing more
is offered on ``m_copy`` until the bit is set again. Setting the bit in the
middle of a message starts the copy with the next message.

Flow control
~~~~~~~~~~~~

Outside reset and the init sweep (see `Reset and init sweep`_), the inputs
drop ``tready`` only while their hold buffer is nearly full, while the op
queue of that direction is nearly full, or while client ops wait for reject
credits (see `Capacity and rates`_). Note that a line-rate burst that starts
on an idle link leaves its output behind by more than 24 messages near its
end, so the input drops ``tready`` there (see `Capacity and rates`_). Outputs
honour ``tready`` with the usual AXI4-Stream rules. The admin queue never
pushes back into the data path.

Messages
--------

A message starts at a field with tag 8 whose value is exactly ``FIX.4.4``.
Its second field must be 9 (BodyLength) and its third 35 (MsgType). It ends
at the SOH of the first field with tag 10. Bytes outside a message are
discarded and counted, and the gate resynchronizes at the next tag-8 field.

BodyLength is the number of bytes from the byte after the SOH that ends the
9 field up to and including the SOH before ``10=``. CheckSum is the sum of
every byte from the ``8`` up to and including that SOH, modulo 256, written as
exactly three digits.

A message is garbled when any of these holds:

- BodyLength or CheckSum does not match, the value of 9 is not one to four
  digits, or the value of 10 is not exactly three digits;
- 8, 9 and 35 are not the first three fields, or 34 is missing;
- 8, 9, 35 or 34 appears twice;
- a tag is empty, longer than five digits or not all digits, or a value is
  empty;
- the message grows past 1,024 bytes (it ends, garbled, at that byte);
- a tag-8 field appears inside it (the message ends, garbled, before that
  field, and a new message starts there when its value is ``FIX.4.4``).

A tag with a leading zero is not valid FIX, and what the gate does with it is
left open.

The tag-8 rule comes first. When the ``8`` or the ``=`` of a tag-8 field is
the 1,025th byte, the message ends, garbled, before the ``8``, and the new
message is parsed normally. A field that only begins with ``8`` (``80=``)
there is cut by the limit like any other byte.

A garbled message is dropped and counted, and consumes no sequence number in
either direction.

Captured fields
~~~~~~~~~~~~~~~

The gate reads these tags. Every other tag passes through untouched.

.. list-table::
   :header-rows: 1

   * - Tag
     - Name
     - Kind
   * - 34, 36
     - MsgSeqNum, NewSeqNo
     - integer
   * - 45
     - RefSeqNum
     - integer, first occurrence only, never malformed (see `RefSeqNum
       translation`_)
   * - 43, 123
     - PossDupFlag, GapFillFlag
     - one character
   * - 11, 41
     - ClOrdID, OrigClOrdID
     - string, at most 20 characters
   * - 1, 55
     - Account, Symbol
     - string, at most 16 characters
   * - 54, 40, 150, 39, 434
     - Side, OrdType, ExecType, OrdStatus, CxlRejResponseTo
     - one character
   * - 38, 32, 151
     - OrderQty, LastQty, LeavesQty
     - quantity
   * - 44, 31
     - Price, LastPx
     - price

A message is malformed when one of its captured tags appears twice, a string
is too long, a character field does not hold exactly one character, a number
does not convert (see below), or a tag that its type requires is missing:

.. list-table::
   :header-rows: 1

   * - Direction and MsgType
     - Required tags
   * - client D
     - 11, 1, 55, 54, 38, 40, and 44 when 40=2
   * - client G
     - 11, 41, 1, 55, 54, 38, 40, and 44 when 40=2
   * - client F
     - 11, 41, 55, 54
   * - exchange 8
     - 11, 150, 39, 151, and 31 and 32 when 150=F
   * - exchange 9
     - 11, 41, 39, 434
   * - either, 4
     - 36

Numbers
~~~~~~~

A price is an optional leading ``-``, digits and at most one ``.``, with at
least one digit. A quantity is the same without a sign, and an integer is
digits only. The value is scaled exactly: a price to 10^PRICE_SCALE, a
quantity to 10^4. Leading zeros never count.

A number is bad, which makes its message malformed, when it has a second
point, a ``-`` anywhere but first or in a quantity or integer, any other
character than a digit, no digit, more than 32 characters, or a point in an
integer, or when it overflows: a scaled price whose magnitude is 10^18 or
more (so at most 18 significant digits), a scaled quantity of 2^48 or more,
or an integer of 2^32 or more.

Digits beyond the scale are never rounded. Zeros there are ignored. A nonzero
digit there makes a price off-tick and a quantity off-lot, and it makes an
execution report malformed when it stands in 151, or in 31 or 32 of a
fill (150=F). In an execution report, 31 and 32 are converted only in a fill
(150=F). Elsewhere they are never bad.

.. list-table::
   :header-rows: 1

   * - Text, PRICE_SCALE 9
     - Result
   * - ``6012.25``
     - 6012250000000
   * - ``6012.2500000000``
     - 6012250000000
   * - ``6012.2500000001``
     - off-tick
   * - ``-0.5``
     - -500000000
   * - ``1.2.3``, ``12-``, ``1e3``
     - bad
   * - ``999999999.999999999``
     - 999999999999999999
   * - ``1000000000``
     - bad (10^18 scaled)

Sequence numbers and session state
----------------------------------

Each direction keeps the next expected inbound 34 of every session, and each
output keeps the next outbound 34 of every session. All of them are 1 after
reset.

A message that is not garbled is checked against the expected inbound number
of its direction before anything else:

- equal: the number is consumed (expected + 1) and the message is handled by
  its type;
- lower with 43=Y: the message is dropped and counted (PossDup);
- otherwise: the message is copied to the admin queue (cause sequence gap),
  not forwarded, the session is stopped and the expected number is left as
  it is.

A 34 that does not convert is neither equal nor lower, so its message is a
sequence gap.

A SequenceReset (35=4) in gap-fill mode (123=Y) is checked like any other
message, so a lower 34 with 43=Y is dropped as PossDup. With the expected 34
it sets the expected number to its 36 when that converts cleanly and is above
the 34, and otherwise the expected number advances by one. A SequenceReset
in reset mode (123 absent or N) is not checked, and when its 36 converts
cleanly it sets the expected number to 36, even when that is not above the
current one. Either kind that is not dropped or diverted as a gap is copied
to the admin queue and stops the session. Orders behind it are then rejected
as stopped instead of being diverted, until the host releases the session.

Every session has one stop bit for both directions. All sessions are stopped
after reset. A session stops on Logon (A), ResendRequest (2), SequenceReset
(4) or Logout (5) in either direction, and on a sequence gap. The host clears
the bit by writing the session to ``SESSION_RELEASE``, which applies to every
op issued after the write is answered. The host writes the expected inbound
numbers with ``CMD_SESSION_WRITE`` and the outbound ones with
``CMD_OUT_SEQ_WRITE``, normally while the session is stopped.

Outcomes
--------

Every message that is not garbled becomes one op, and ops pass the decision
pipeline in the order in which their messages completed, across both
directions. A message completes when its last beat is accepted, and of two
messages that complete in the same cycle the client one goes first. So each
direction's decisions come out in completion order, and session order is
kept. The one exception is a client op that waits for a reject credit (see
`Capacity and rates`_): exchange ops that complete after it pass it, and
their effect on exposure is seen by its checks. No op passes an earlier op of
the other direction in any other case. An op whose message completes in cycle
T issues in cycle T + 5 when it waits for nothing, or T + 6 for an exchange
refusal whose 45 is looked up (see `RefSeqNum translation`_). It issues later
only while it waits for an earlier op, for a reject credit or for a hold of
the decision pipeline.

.. list-table::
   :header-rows: 1

   * - Direction
     - MsgType
     - Outcome
   * - client
     - D
     - checked, then forwarded with an order entry inserted and exposure
       reserved, or rejected with a 35=8 report
   * - client
     - G
     - checked like D on the new values, or rejected with a 35=9 report
   * - client
     - F
     - forwarded when well formed and the session is not stopped, else
       rejected with a 35=9 report; no risk check or kill holds it back
   * - client
     - 0, 1, 3, H
     - forwarded
   * - either
     - A, 2, 4, 5
     - copied to the admin queue, not forwarded, session stopped
   * - client
     - any other (including 8, 9, j)
     - rejected with a 35=j report
   * - exchange
     - 8, 9
     - exposure updated when the order is known and the report well formed,
       forwarded
   * - exchange
     - 3, j
     - forwarded and copied to the admin queue; the session keeps running
   * - exchange
     - any other
     - forwarded

Every forwarded message is renumbered (see `Outbound editing`_). Exchange
messages of a stopped session are handled normally, so fills are never lost.
A malformed execution report is forwarded and counted without touching
exposure, and so is a report whose order is unknown.

A G targets the entry found by its 41 on its own session. The new order
keeps the target's account, instrument and side; the G's own 1, 55 and 54
are not compared, and reasons 6 and 7 do not apply to a G. The new ClOrdID is inserted as a pending entry with its full
new reservation, and the target keeps its own reservation until the exchange
answers.

Checks and reject reasons
~~~~~~~~~~~~~~~~~~~~~~~~~

The checks of D and G run together, and the report carries the first failing
reason in this order. F is rejected only as stopped or malformed, and an
unsupported MsgType always as unsupported.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Fails when
     - 103 after reset
     - Text (58)
   * - 1
     - session stopped
     - the session's stop bit is set
     - 2
     - SESSION STOPPED
   * - 2
     - session kill
     - the session's kill bit is set
     - 2
     - SESSION KILLED
   * - 3
     - account kill
     - the account's kill bit is set
     - 2
     - ACCOUNT KILLED
   * - 4
     - malformed
     - see `Captured fields`_; for D and G also a bad 38 or 44
     - 0
     - MALFORMED
   * - 5
     - OrdType
     - 40 is not 2 (limit)
     - 11
     - UNSUPPORTED ORDTYPE
   * - 6
     - unknown symbol
     - 55 is not in the Symbol table
     - 1
     - UNKNOWN SYMBOL
   * - 7
     - unknown account
     - 1 is not in the Account table
     - 15
     - UNKNOWN ACCOUNT
   * - 8
     - duplicate ClOrdID
     - 11 is live or pending on the session, or an earlier op in flight
       inserts it
     - 6
     - DUPLICATE CLORDID
   * - 9
     - unknown target
     - G only: 41 is not found
     - 5
     - UNKNOWN ORDER
   * - 10
     - off-tick
     - price not a multiple of tick, or a nonzero price digit beyond the scale
     - 99
     - OFF TICK
   * - 11
     - off-lot
     - quantity not a multiple of lot, or a nonzero quantity digit beyond four
       decimals
     - 99
     - OFF LOT
   * - 12
     - maximum quantity
     - quantity above the instrument's maximum
     - 3
     - MAX QTY
   * - 13
     - collar
     - \|p - ref\| x 10,000 > band x \|ref\| (band 0 disables)
     - 99
     - PRICE COLLAR
   * - 14
     - position
     - buy: net + open buy + qty > limit; sell: open sell + qty - net > limit
     - 3
     - POSITION LIMIT
   * - 15
     - open notional
     - account open notional + N > open limit
     - 3
     - OPEN NOTIONAL LIMIT
   * - 16
     - gross notional
     - account gross notional + N > gross limit
     - 3
     - GROSS NOTIONAL LIMIT
   * - 17
     - table full
     - no free order entry or index slot
     - 99
     - TABLE FULL
   * - 18
     - throttle
     - the session's token bucket is empty
     - 99
     - THROTTLED
   * - 19
     - unsupported
     - client MsgType outside the table above
     - 0
     - UNSUPPORTED MSGTYPE
   * - 20
     - overflow
     - the hold buffer abandoned the message (see `Capacity and rates`_)
     - 99
     - BUFFER OVERFLOW

N is the order's notional, \|price\| x quantity x multiplier. A tick or lot of
zero disables the multiple test, and a nonzero digit beyond the scale is still
off-tick or off-lot. Side 1 (Buy) and 3 (Buy minus) are buys, and every other
value of 54 counts as a sell, in the position check and in exposure. The
position check uses signed arithmetic wide enough never to wrap. Every check
counts every earlier decision: an op sees the reservations and releases of
every op issued before it, even those still in the pipeline.

The token bucket of a session holds up to ``depth`` tokens and refills by
``rate`` / 65,536 tokens per clock cycle, computed when an op uses it. An op
uses the bucket 12 cycles after it issues, so two orders of one session see
the refill of the cycles between their issues. Only an order that passes
every other check takes a token. A depth of 0, the value
after reset, disables the throttle.

Exposure
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Kept per
     - Changed by
   * - open notional
     - account
     - \+ N at accept; set from LeavesQty on every report; - when the entry
       ends
   * - filled notional
     - account
     - \+ \|LastPx\| x LastQty x multiplier on every fill; cleared by the host
   * - gross notional
     - account
     - open notional + filled notional
   * - net position
     - instrument
     - \+ LastQty on a buy fill, - LastQty on a sell fill
   * - open buy, open sell
     - instrument
     - like open notional, in quantity

An accepted D reserves N and an accepted G reserves its new N in full.

Every 35=8 and 35=9 from the exchange looks up both 11 and 41 on its session.
A report acts on the entry found by 11, or on the entry found by 41 when 11 is
not found (a cancel's own ClOrdID is never in the table).

- 150=F (trade): net position moves by LastQty and filled notional grows by
  \|LastPx\| x LastQty x multiplier.
- LeavesQty (151) is authoritative: on every 35=8 the entry's open quantity
  becomes LeavesQty and its reservation \|price\| x LeavesQty x multiplier at
  the entry's own price, with open buy or sell following.
- 150=4 (canceled), 8 (rejected), C (expired) and 3 (done for day), and a
  LeavesQty of 0, end the entry: its reservation is released and its index
  entry removed.
- 150=5 (replaced) makes the entry of 11 live with its LeavesQty and ends the
  entry of 41 if it still exists. When 11 is not found, a 150=5 acts on the
  entry of 41 like any other report, so that entry takes LeavesQty and stays.
- 150=E (pending replace) applies LeavesQty to the entry of 41 only. The
  pending entry of 11 keeps its full reservation, so an exchange that reports
  the old quantity while the replace is pending never lowers the gate's view
  of what may become open.
- 35=9 with 434=2 ends the pending entry found by 11 and touches nothing
  else. With any other value of 434 it changes nothing.

An exchange refusal with 35=3 or 35=j names the refused message by
RefSeqNum (45), the outbound number that the gate gave it on exchange out. The
gate maps that number back to the client's own number and to the order, as
described next. The copy on the admin queue keeps the exchange's 45.

RefSeqNum translation
~~~~~~~~~~~~~~~~~~~~~

Each session keeps a map of the last 16 numbers it sent on exchange out. The
entry for outbound number n sits in slot n mod 16 of the session and holds n,
whether the message came from the client or the host, the client's original
34 and, for a forwarded D or G, its ClOrdID.
Every message renumbered on exchange out writes its slot when its first beat
is accepted there, forwarded client messages and host messages sent with the
renumber bit alike. Host messages sent without the renumber bit write
nothing. A slot holds the newest message sent with its number, and
``OUT_SEQ_WRITE`` clears nothing.

An exchange 35=3 or 35=j whose 45 is a valid sequence number (an integer by
the rules of `Numbers`_) looks up slot 45 mod 16 of its session. When its
last beat is accepted on exchange in at cycle T, the lookup sees every
message whose first beat was accepted on exchange out at or before cycle
T + 2, and none accepted later. It is found when the slot holds exactly that
number and a client message.

- Found: the forwarded refusal has its 45 replaced by the client's original
  34, in decimal without leading zeros, and its 9 and 10 recomputed with the
  rest of the outbound editing. When the named message was a D or G and the
  entry it inserted is still open, that entry ends as a 35=8 with 150=8 on
  that D's or G's own 11 would end it: its reservation is released and its
  index entry removed. For a G this is the new order of its 11, also after a
  150=5 made it live; the order named by its 41 is untouched.
- Not found (a number older than the last 16 of the session, a number never
  sent, a host message, a 45 missing or not a valid number): the refusal is
  forwarded with its 45 unchanged and counted in counter 28.

Only the first 45 of a message is translated, wherever it stands, and a
second 45 is not malformed. The refusal is otherwise handled as in
`Outcomes`_: forwarded, copied to the admin queue, and the session keeps
running. A refusal that is not forwarded (dropped as PossDup, diverted as a
sequence gap, or abandoned) has no effect on the map's side at all: no 45 is
translated, no entry ends and counter 28 does not count it. A refusal ends
its entry as a 150=8 report would, whatever the exchange reported before,
since an exchange does not refuse a message that it has acknowledged. A
refusal changes no other exposure, and it never stops the session.

An entry is told apart by its session, its ClOrdID, the client's 34 of the
message that inserted it and the session's epoch when that message was
checked. The epoch of a session is 0 after reset and counts, modulo 4096, the
times the client's expected 34 was set below its current value, by a
SequenceReset, by ``SESSION_WRITE`` or by a wrap from 2^32 - 1 to 0. An entry
that has already ended, an entry inserted by ``ORDER_INSERT`` and a later
order with the same ClOrdID are not touched, even when that order repeats the
34 after such a change. Only an order that repeats both after a multiple of
4096 changes would be taken for the refused one. The refusal's own 11, 41,
150, 39 and quantities play no part, a malformed refusal that is forwarded
ends the entry as well, and counters 12 and 26 never count it. The end takes
effect in the refusal's place in issue order, like any op's. So when it
applies, a D that completes on client in after the refusal and reuses the
refused ClOrdID is checked on its own and is not a duplicate.

For example, when the client sends a D with 34=12 that leaves as 34=7000, and
the exchange answers 35=3 with 45=7000, the client receives 45=12, the D's
order entry ends and its reservation is released.

Outbound editing
----------------

Every message that leaves on exchange out or client out (forwarded orders and
reports, reject reports, and host messages sent with the renumber bit) is
renumbered from the output's per-session counter:

- the value of 34 becomes the counter in decimal without leading zeros, and
  the counter advances by one;
- on client out, the first 45 of a refusal whose number was found becomes
  the client's original 34 (see `RefSeqNum translation`_);
- 9 becomes the received BodyLength plus the change in the length of 34's
  value and of a translated 45, written in decimal without leading zeros;
- 10 is recomputed over the bytes emitted before it, three digits.

Every other byte leaves as it came. Client out has one counter per session,
shared by forwarded reports, reject reports and host messages, in emission
order.

Reject reports
~~~~~~~~~~~~~~

Reject reports leave on client out, on the session of the rejected message,
between whole messages. While a report waits at the client-out merger, each
other source (forwarded reports, host messages) starts at most one message
ahead of it, so with client out and ``m_copy`` always ready it starts within
the longest forwarded report plus the longest host message, in beats, after
it reaches the head of the reject queue. With ``<...>`` for values and 34
numbered by the editor:

.. list-table::
   :header-rows: 1

   * - Rejected
     - Report
   * - D
     - ``8=FIX.4.4|9=..|35=8|34=..|49=<s>|56=<t>|52=<time>|37=NONE|11=<ClOrdID>|17=<n>|150=8|39=8|55=<Symbol>|54=<side>|151=0|14=0|6=0|103=<code>|58=<text>|10=..|``
   * - G, F
     - ``8=FIX.4.4|9=..|35=9|34=..|49=<s>|56=<t>|52=<time>|37=NONE|11=<ClOrdID>|41=<OrigClOrdID>|39=8|434=<2 for G, 1 for F>|102=<code>|58=<text>|10=..|``
   * - other MsgType
     - ``8=FIX.4.4|9=..|35=j|34=..|49=<s>|56=<t>|52=<time>|45=<RefSeqNum>|372=<RefMsgType>|380=3|58=<text>|10=..|``

``<s>`` and ``<t>`` are the session's CompIDs (``GATE`` and ``CLIENT`` after
reset), ``<time>`` is the ``SENDING_TIME`` register, ``<n>`` counts 35=8
rejects from 1 after reset, ``<code>`` is ``REJECT_CODE`` of the reason in
decimal without leading zeros, and ``<RefSeqNum>`` is the rejected message's
34 in decimal without leading zeros. A string field that the rejected message
did not carry is sent empty, and so is a character field (54) that did not
hold exactly one character. A string longer than its limit is echoed cut to
the limit.

Admin queue
-----------

Messages for the host leave on ``m_admin`` as one header beat followed by
the message as received, with ``tlast`` on its last beat.

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
   * - 7:0
     - cause: 1 session message (A, 2, 4, 5), 2 sequence gap, 3 exchange
       reject (3 or j), 4 abandoned message (record only)
   * - 8
     - direction: 0 client in, 1 exchange in
   * - 21:16
     - session
   * - 42:32
     - message length in bytes

A message bound for the queue is stored in its direction's hold buffer like
any other (see `Capacity and rates`_) and waits there until the queue takes
it. The queue takes one message at a time from either direction, at about two
beats in three cycles. It holds 4 KiB, or 512 beats, where each message takes
its header beat and whole beats, and up to three more beats wait at the
output, so a host that reads nothing finds 515 beats held. A message that does not fit when the queue takes it is dropped whole
and counted, and its session still stops when its type says so.

Host transmit queue
-------------------

The host sends messages on ``s_host`` as one header beat followed by a
complete message, with ``tlast`` on its last beat.

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
   * - 0
     - destination: 0 client out, 1 exchange out
   * - 13:8
     - session
   * - 16
     - renumber: take 34 from the output's counter and recompute 9 and 10

Without the renumber bit the message leaves unchanged, which is how the host
resends messages with their original numbers. A message over 1,024 bytes, on
a session of ``SESSIONS`` or more, or with the renumber bit but without 9, 34
or 10, is dropped and counted. This is how the host logs a session on at the
exchange, answers the client's Logon and answers a ResendRequest.

On exchange out a host message waits while a message of its session that
client in has completed is undecided, or decided and not yet started, so
that the order, which came first, leaves first. Only the 8 oldest messages
that wait in the client direction's hold are looked at, and an order whose
last beat opens a new segment of its session within about 4 cycles of the
host message's start can be missed. Once it has waited 511 cycles for such
orders, it waits only for its session to have nothing open, and no new
message of its session starts until it has started. Once it has waited 511
cycles at the head of the queue, whatever held it, its quanta go ahead of
new messages. So no flow of orders can hold it for good.
Host messages leave in the order the host sent them, whatever their output,
so a host message for client out also waits behind one that waits so.

Registers
---------

Registers are 32 bits wide at byte addresses. Only the bytes that ``WSTRB``
enables are written. Unmapped reads return 0, and writes to read-only or
unmapped addresses are ignored. Both answer OKAY. The port answers from the
first cycle after reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x414C4231
   * - 0x0004
     - BUILD
     - RO
     - [7:0] SESSIONS, [11:8] PRICE_SCALE, [19:16] log2 ORDERS, [27:24] log2
       INSTRUMENTS
   * - 0x0008
     - CONTROL
     - RW
     - [0] interrupt enable (reset 0), [1] COPY_ENABLE (reset 1, see
       `Client-out copy`_)
   * - 0x000C
     - STATUS
     - RO
     - [0] init done, [1] command busy, [2] admin queue not empty
   * - 0x0010
     - CMD
     - WO
     - [4:0] command; starts it with CMD_INDEX and CMD_DATA; SLVERR while
       busy
   * - 0x0014
     - CMD_INDEX
     - RW
     - [15:0]
   * - 0x0018
     - CMD_RESULT
     - RO
     - [0] busy, [2:1] status of the last command
   * - 0x0040 + 4k
     - CMD_DATA[k]
     - RW
     - k = 0 to 15
   * - 0x0080 + 4k
     - CMD_RDATA[k]
     - RO
     - the answer, k = 0 to 15
   * - 0x0100, 0x0104
     - SESSION_KILL
     - RW
     - one bit per session, 31:0 then 63:32, where the bits of sessions
       ``SESSIONS`` and above read 0 and ignore writes
   * - 0x0108, 0x010C
     - SESSION_STOPPED
     - RO
     - one bit per session, laid out as SESSION_KILL
   * - 0x0110
     - SESSION_RELEASE
     - WO
     - [5:0] session to release
   * - 0x0114
     - SESSION_FLUSH
     - WO
     - [5:0] session whose partial messages are dropped
   * - 0x0120 + 4k
     - ACCOUNT_KILL[k]
     - RW
     - accounts 32k to 32k+31, k = 0 to 7
   * - 0x0200 + 4r
     - REJECT_CODE[r]
     - RW
     - [7:0] value of 103 or 102 sent for reason r
   * - 0x0300 + 4k
     - SENDING_TIME
     - RW
     - 21 characters, character i in byte i, k = 0 to 5
       (``19700101-00:00:00.000`` after reset)
   * - 0x0400 + 8c
     - COUNTER[c]
     - RO
     - low 32 bits; reading it latches the high word
   * - 0x0404 + 8c
     - COUNTER_HIGH[c]
     - RO
     - bits 47:32 as latched

CONTROL reads 0x00000002 after reset. ``o_irq`` is high while CONTROL[0] is
set and the admin queue holds a message.

Counters
~~~~~~~~

Counters are 48 bits and zero after reset.

.. list-table::
   :header-rows: 1

   * - c
     - Counts
   * - 0, 10
     - client / exchange messages that reached the pipeline
   * - 1, 11
     - client / exchange messages forwarded
   * - 2
     - client messages rejected
   * - 12
     - execution reports whose order is unknown
   * - 3, 13
     - garbled messages, client / exchange
   * - 4, 14
     - bytes discarded outside messages
   * - 5, 15
     - bad beats dropped
   * - 6, 16
     - PossDup messages dropped
   * - 7, 17
     - sequence gaps
   * - 8, 18
     - messages dropped because the hold buffer overflowed
   * - 9, 19
     - messages bound for the admin queue, those it drops included
   * - 20
     - admin messages dropped for lack of space
   * - 21, 27
     - host messages sent, dropped
   * - 22
     - reject reports sent
   * - 23
     - orders and ``ORDER_INSERT`` commands refused as table full
   * - 24, 25
     - ClOrdID inserts into the stash, stash entries relocated into the
       table (a move of another key that makes room is not counted)
   * - 26
     - malformed execution reports
   * - 28
     - exchange refusals (35=3, 35=j) forwarded with their 45 not found in
       the map
   * - 32 + r
     - rejects for reason r

Commands and tables
-------------------

Tables are read and written through a command mailbox. The host fills
``CMD_INDEX`` and ``CMD_DATA``, writes the command code to ``CMD``, polls
``CMD_RESULT`` until busy clears and reads the answer from ``CMD_RDATA``. The
status is 0 OK, 1 not found, 2 exists or 3 refused. An index out of range is
refused. Code 0 does nothing and completes with status 0, and every other
code outside the
table below is refused. Commands written before the init sweep ends wait for
it. In the layouts below, ``wK`` is ``CMD_DATA[K]`` (or ``CMD_RDATA[K]`` for
answers), a multi-word value starts with its low word, and a string is
left-aligned with character i in byte i mod 4 of word i/4 and zero-padded.

.. list-table::
   :header-rows: 1

   * - Code
     - Command
     - Index
     - Data
   * - 1
     - INSTR_WRITE
     - instrument
     - w0-1 tick, w2-3 lot (48 bits), w4[15:0] multiplier, w4[31:16] collar
       band in basis points, w5-6 reference price, w7-8 maximum quantity,
       w9-10 position limit (48 bits)
   * - 2
     - INSTR_READ
     - instrument
     - answer as written, and w11-12, w13-14 the tick and lot reciprocals
   * - 3, 5
     - SYMBOL_SLOT_WR, ACCOUNT_SLOT_WR
     - bucket
     - w0[0] way, w0[1] slot, w0[2] valid, w1 instrument or account index,
       w2-5 key
   * - 4, 6
     - SYMBOL_SLOT_RD, ACCOUNT_SLOT_RD
     - bucket
     - w0[1:0] way and slot; answer w0[2] valid, w1 index, w2-5 key
   * - 7
     - ACCOUNT_WRITE
     - account
     - w0-3 open-notional limit, w4-7 gross-notional limit (128 bits each)
   * - 8
     - ACCOUNT_READ
     - account
     - answer w0-7 the limits, w8-11 open notional, w12-15 gross notional
   * - 9
     - GROSS_CLEAR
     - account
     - filled notional set to 0
   * - 10
     - POSITION_READ
     - instrument
     - answer w0-1 net position, w2-3 open buy, w4-5 open sell
   * - 11
     - ORDER_INSERT
     - session
     - w0-4 ClOrdID, w5[7:0] account, w6 instrument, w7[7:0] side as its
       FIX character (0x31 or 0x33 a buy, any other a sell), w8-9 price,
       w10-11 open quantity; status 2 for a duplicate, 3 when full
   * - 12
     - ORDER_READ
     - session
     - w0-4 ClOrdID; answer w5-11 as above, w7[8] pending, w12 order index;
       an entry inserted by a G reads side 1 when its target was a buy and
       2 when it was a sell
   * - 13
     - ORDER_END
     - session
     - w0-4 ClOrdID; ends the entry and releases its exposure
   * - 14
     - SESSION_WRITE
     - session
     - w0 mask (bit 0: w1, bit 1: w2, bit 2: w3-4), w1 expected inbound 34 on
       client in, w2 on exchange in, w3[15:0] token rate, w4[15:0] depth
   * - 15
     - SESSION_READ
     - session
     - answer w1-4 as written, w5 whole tokens now
   * - 16
     - HASH_PROBE
     -
     - w0[1:0] table (0 ClOrdID, 1 Symbol, 2 Account), w1-6 key; answer
       w0[15:0] and w1[15:0] the hashes of ways 0 and 1
   * - 17
     - COMP_ID_WRITE
     - session
     - w0-3 SenderCompID, w4-7 TargetCompID of reject reports
   * - 18
     - OUT_SEQ_WRITE
     - session
     - w0[0] output (0 exchange out, 1 client out), w1 next outbound 34
   * - 19
     - OUT_SEQ_READ
     - session
     - w0[0] output; answer w1

ORDER_INSERT reserves exposure like an accepted D without running the checks,
and ORDER_END releases it like a cancel. Writing the token settings fills the
bucket. INSTR_WRITE is answered only once every op issued before it has been
decided.

Hash tables
~~~~~~~~~~~

Symbol, Account and ClOrdID are each found in a two-way cuckoo table. Each way
has B buckets of two slots, with B = INSTRUMENTS/2, 128 and ORDERS/2. The
bucket of a key in way w is the low log2(B) bits of its H3 hash for that table
and way.

The hash is an XOR over the set bits of a 168-bit key. Key bit i contributes
row i, the low 16 bits of the (i+1)th state of the xorshift generator
``x ^= x << 13; x ^= x >> 17; x ^= x << 5`` on 32 bits, started from the
table and way's seed:

.. list-table::
   :header-rows: 1

   * - Table
     - Way 0 seed
     - Way 1 seed
   * - ClOrdID
     - 0x6A09E667
     - 0xBB67AE85
   * - Symbol
     - 0x3C6EF372
     - 0xA54FF53A
   * - Account
     - 0x510E527F
     - 0x9B05688C

A Symbol or Account key is the string in bits 127:0, character i in bits
8i+7:8i, zero above. A ClOrdID key adds the session in bits 165:160.
``HASH_PROBE`` returns the two hashes of any key.

The host places Symbol and Account entries itself, writing a whole slot at a
time, and keeps every key in one of its two buckets. The gate inserts and
removes ClOrdID entries itself. An insert takes a free slot in either bucket.
When all four slots are taken the key goes to an eight-entry stash, and a
background mover relocates occupants to their other way in free cycles.

An insert (D, G or ORDER_INSERT) is refused as table full when no order entry
is free, or when the key's four slots and every stash entry are taken. This
counts the effect of every op issued before it (its decision, its deletes and
inserts), as for every other check, and not places held by ops that are later
rejected. Keys chosen at random see no table full below 90% of ORDERS. Keys
chosen to share both buckets fill the four slots, the fifth goes to the stash,
and the eight stash entries are then the limit.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - host table or limit write, and an op in flight
     - ops issued before the command see the old contents, ops issued after
       its answer the new, and no op sees a mix; an op issued in between sees
       one or the other
   * - kill bit, and a message streaming in
     - sampled when the message's op issues after its last byte, so the
       message is rejected or passed whole, never truncated
   * - release, and an op in flight
     - applies to ops issued after the write is answered
   * - flush, and a segment of that session
     - the partial message is dropped and the rest of that segment is
       discarded up to the next tag-8 field. The dropped part is counted
       nowhere, and the rest is counted as discarded bytes.
   * - fill and replace of one order
     - handled in completion order by the rules of `Exposure`_; each order
       of arrival has one defined result
   * - two D with one ClOrdID in flight together
     - when the first is accepted it inserts the key and the second is
       rejected as duplicate; when the first is rejected the second is
       checked on its own
   * - ORDER_INSERT and a D with the same ClOrdID
     - in issue order: the later one is refused or rejected as duplicate
   * - exchange refusal that ends an order, and a client op
     - in completion order: a client op that completes after the refusal
       sees the entry ended and its reservation released, one that completes
       before it does not
   * - outbound counter write, and a message being edited
     - applies to messages whose first byte reaches the editor after the
       answer

Writes to ``SESSION_KILL``, ``ACCOUNT_KILL`` and ``SESSION_RELEASE`` and
the commands written to ``CMD`` (``SESSION_WRITE`` among them) take effect in
the order in which they were written. A kill-bit or release write is not
taken while a command is busy, and its AXI4-Lite write response is sent once
it has taken effect, so every op issued after the response sees it together
with every command written before it. For example, a host that writes a
lower open-notional limit and then clears an account's kill bit never lets
an order of that account be checked against the old limit with the kill bit
clear.

Reset and init sweep
--------------------

There is one clock domain, and ``i_rst_n`` resets all of it. It is sampled
on the rising edge of ``i_clk`` and must arrive at the block no later than
200 ps after that edge, from a register or reset synchronizer of the
``i_clk`` domain placed next to the block. Reset clears
every table's valid bits, every exposure value, every counter, the queues
and the partial messages, sets every sequence counter to 1 and stops every
session. After reset ends, an init sweep of about ORDERS cycles clears the
tables. From the first cycle in which ``i_rst_n`` is low until the sweep
ends, every stream input is not ready and every stream output is idle.
While ``i_rst_n`` is low, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``o_irq``
are low too. The AXI4-Lite port answers from the first cycle after reset, ``STATUS[0]`` shows
the end of the sweep, and a command written before it waits for it.

Capacity and rates
------------------

Each direction holds messages in a 32 KiB buffer of 512 pages of 64 bytes,
and every message starts on a page of its own. An input stays ready while at
least 32 pages are free and at most 24 stored messages wait for their turn at
the egress. With 64 sessions that leaves room for about 350 bytes of
unfinished message per session. When fewer than 32 pages are free and every
used page belongs to an unfinished message, the gate abandons the unfinished
message with the most bytes and repeats until 32 pages are free again, so
traffic always progresses. The rest of an abandoned message is parsed but not
stored.

Sizes are compared a few cycles late, ties go to the lowest session, and
whether every used page belongs to an unfinished message depends on when the
outputs free pages. So a testbench cannot tell in advance which message is
abandoned. It finds the abandoned messages from counters 8 and 18, the admin
records and the overflow rejects, and checks the outcome of each by the
rules below.

An abandoned message still completes as an op with all its captured fields,
and it has exactly one outcome, decided from those fields. Every abandoned
message that is not garbled is counted as overflowed (counters 8 and 18). One
that turns out garbled makes no op and is counted as garbled only.

- The sequence check comes first, as for a stored message. A lower 34 with
  43=Y is dropped and counted as PossDup. Any other mismatch is counted as a
  sequence gap, stops the session, leaves the expected number as it is, and
  puts a record (below) on the admin queue instead of the message.
- With the expected 34, a client application message (every MsgType except
  0, 1, 2, 3, 4, 5 and A) is rejected with reason 20 (overflow): a D with a
  35=8 report, a G or F with a 35=9 report (434=2 for G, 1 for F), and any
  other MsgType with a 35=j report. The number is consumed as for any
  rejected message. No risk check runs and no exposure changes.
- Every other abandoned message, every abandoned exchange message among
  them, has no effect. The expected 34 is not advanced, the session stops,
  and the admin queue gets a record instead of the message. A SequenceReset
  in reset mode has no sequence check to come first, so an abandoned one
  always has this outcome, whatever its 34 and 43.

So an exchange message never changes exposure without reaching the client,
and a SequenceReset that was abandoned does not move the expected number. The
host asks for a resend, and the replay arrives with the expected number and
is handled once.

The admin record of an abandoned message is a header beat with cause 4, the
direction, the session and a length of 8, followed by one beat with the
message's 34 in bits 31:0 (0 when it did not convert) and the two characters
of its 35 in bits 47:32, character 0 in bits 39:32. It counts as an admin
copy (counters 9 and 19), and it is dropped and counted like any admin
message when the queue has no room for it.

The outputs carry at most one beat per cycle, and each message leaves in beats
of its own, so a message of L bytes takes L/8 cycles at its input and L/8
rounded up at its output (3.5 bytes more on average). An output also idles
while the messages of its input are still incomplete or undecided, and it can
never win those cycles back while its input carries a beat in every cycle.
During such a line-rate burst the number of stored messages waiting for the
output grows by those idle cycles plus the rounding of every message,
counted in messages::

  W = (idle output cycles + rounding beats - incomplete bytes / 8) / beats per message

and the input drops ``tready`` while W is above 24. For example, with 64
sessions sending 256-byte segments of 100- to 400-byte orders back to back,
the unfinished orders of the 64 sessions always hold about 1,000 beats, the
output idles about 1,250 cycles in the first round of segments, before the
first orders complete, and each order adds 0.44 beats. By this count W stays
near 15 and passes 24 only after about 1,100 orders (35,000 cycles).

A burst that ends drains its unfinished bytes while the input still runs at
line rate, so W rises towards (idle output cycles + rounding beats) / beats per
message in its last round. For example, when each of 64 sessions sends eight
such orders back to back, an output that sent every message from its last
input beat on, in whole beats, would still owe about 1,500 beats at the
input's last beat. That is at least 29 messages of at most 51 beats, so the
input drops ``tready`` for some cycles near the end of such a burst.
The target load, whose idle cycles of link overhead leave the output about a
fifth of its cycles spare, never backs up while the sessions' message ends
are spread over the round. When every session ends its long orders in the
same round, the output can fall far behind (see `Latency`_).

Every client op except MsgType 0, 1, 2, 3, 4, 5 and A may need a reject
report, so it takes one of 16 reject credits at issue and waits there while
none is left. The credit comes back with the op's decision when the op is not
rejected, and otherwise once the last beat of its report has passed to the
client-out merger.

A reject report is longer than the order that it answers (about 150 bytes
against 100). When exchange in runs at the target load, client out can carry
reject reports for about 18% of 100-byte client orders. Beyond that the reject
queue fills, client ops wait at issue and client in is backpressured, while
exchange traffic goes on unhindered.

Latency
-------

Decision latency runs from the cycle that accepts a message's last input beat
to the cycle its decision leaves the decision pipeline (``u_risk.o_dec_valid``
inside the top). First-byte latency runs to the first beat of the forwarded
message on exchange out. The targets are 24 and 28 cycles, as maxima under
the target load: 64 sessions on each input in round robin, 256-byte segments
each followed by the idle cycles of 78 bytes of link overhead, orders of 100
to 400 bytes, both directions at once.

A message also waits for the earlier messages of its own session, which share
its byte stream, and for messages of other sessions that are due before it,
so the 28 cycles cannot hold for every order. Beyond the 28 cycles each
forwarded order is held to an ideal schedule, which shows what session order
and the other sessions force, plus a fixed pipeline allowance. This bound is
the design's own and is not the requirement. It holds with every output
ready.

Ideal schedule
~~~~~~~~~~~~~~

The ideal schedule is computed from two cycles per message: T, the cycle
that accepts its last input beat, and D, the cycle its decision leaves the
decision pipeline, seen at the same point as the decision latency. It sends
one beat on exchange out in every cycle that has one to send, with no
pipeline between a decision and the port. Host messages are not scheduled by
it. A cycle t of the ideal is taken by a host message when exchange out
carried a beat of one in cycle t + 4, and no order is sent in it. An order
also waits for every host message of its session whose first beat exchange
out carried by the order's cycle T + 4. When exchange out carried the last
beat of such a host message in cycle L, the ideal sends no beat of the order
before cycle L - 3.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Term
     - Definition
   * - due cycle d
     - T + 28.
   * - beats N
     - The stored length divided by 8 and rounded up, plus one beat for every
       started 8 bytes that 9 gains, plus one beat for every started 8 bytes
       that 34 gains in the 32-byte stored line of its first digit (its new
       length less its old digits in that line). This is what the design pays
       when it splits the message at every line, so the ideal is never
       cheaper.
   * - queue of a session
     - Its messages in input order. A message joins in cycle T + 1 and
       leaves after its last beat is sent, or in cycle D when its decision is
       anything but forwarding. Garbled messages never join.
   * - head
     - The oldest message in the queue. It can be sent from cycle D on, when
       its decision is to forward it.
   * - follower f
     - The message right behind the head, decided or not. The rule looks
       one message down the queue and no further.
   * - effective deadline e
     - For a head whose first beat has not been sent, its due cycle d. For a
       started head with R beats still to send, d + N when it has no
       follower, and otherwise the earlier of d + N and d_f - R.

In every cycle that no host message takes, the ideal sends the next beat of
the head, among those that can be sent, with the earliest effective
deadline. Ties go to the message
that was sent the beat of the previous cycle, then to the lowest session. The
ideal first byte of a message is the cycle of its first beat.

For example, session 1's order A is in progress with 30 beats left at cycle
100, and its follower B is due at 140, so A's effective deadline is
140 - 30 = 110. Session 2's new order X is due at 115. A is sent until cycle
106, when with 24 beats left its effective deadline of 116 is later than
X's 115, and X's first beat is sent. From cycle 107 X counts d + N = 128,
and A, at 116, goes on.

Checking the first byte
~~~~~~~~~~~~~~~~~~~~~~~

The design adds to the ideal an allowance of 24 cycles, made up as below.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Part of the allowance
     - Cycles
   * - decision to the port (scheduler output register, editor)
     - 4
   * - a follower reaches the scheduler's keys at T + 9 rather than T + 1
     - 8
   * - comparison tree over the sessions' keys
     - 2
   * - line quantum in progress (four stored beats and two added beats),
       where the ideal can switch at any beat
     - 6
   * - a line already read ahead for the previous choice
     - 4
   * - allowance A
     - 24

For every forwarded order the first byte on exchange out, F, must satisfy
the following, with every output ready::

  F <= max(T + 28, F_ideal + 24)

where F_ideal is its ideal first byte. An order counts as past 28 when
F > T + 28, and as past 28 in the ideal when F_ideal > T + 28.

The bound assumes that a follower reaches the scheduler while it waits in
one of the egress's 8 slots or at the head of the writer's queue. While more
than 8 messages of the direction wait for the output, a follower behind them
is not seen, and its predecessor can be held back longer than the allowance.

The ideal itself is often past 28 at the target load. For example, session
1's segment ends a 400-byte order A (51 beats) at cycle 17 and its 100-byte
follower B at 30. A is decided at 41 and its last beat in the ideal leaves at
91 at the earliest, so B's ideal first byte is 92 or later, 34 cycles past its
due cycle of 58. The design may then send B's first byte up to cycle 116.

When every session ends its long orders in the same round, even the ideal
falls far behind. For example, 64 sessions each send 400 and 100-byte orders
alternately, all at the same stream offset, in 256-byte segments at the
target load. In every other round each session's segment ends one order of
51 beats and one of 13, which asks exchange out for 64 beats in each slot of
about 42 cycles. Over the 64 slots of the round the output falls about 1,400
beats behind, first bytes come more than 1,000 cycles late, and client in
drops ``tready`` once more than 24 messages wait.
