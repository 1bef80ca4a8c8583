Interface specification
=======================

Voltaic-QSD takes two streams of Ethernet frames, each from a 25GbE MAC, pulls
32-byte order events out of their UDP payloads, and runs every event through
one ordered pipeline in the core clock domain. The pipeline keeps the session
sequence state, a table of live orders, a book per symbol, windowed counters
per participant and a count-min sketch over participant-symbol pairs. It
tests each accepted event against the configured alert classes and writes
alert and statistics records to a host DMA stream. Configuration, counters
and table access are on APB.

This chapter specifies everything that can be seen at the block's ports. The
sizes are those of the full build. The reduced build used for layout changes
only the sizes listed under Sizes.

Sizes
-----

=============================  ========  =======
Parameter                      Full      Reduced
=============================  ========  =======
symbols                        1,024     64
participants                   4,096     256
sessions                       64        64
order table buckets per way    8,192     256
order table entries            131,072   4,096
stash entries                  64        64
sketch rows                    4         4
sketch row width               4,096     256
heavy-hitter slots             256       32
panes per window               16        16
window ticks per book side     256       256
overflow levels per book side  32        32
message FIFO entries per port  32        32
pair table sets                2,048     64
pair table ways per set        4         4
throttle entries               4,096     256
throttle command FIFO entries  16        16
=============================  ========  =======

Ports
-----

All ports of one clock domain are sampled on the rising edge of that domain's
clock. Resets are active low, asserted asynchronously and released
synchronously inside the block.

=====================  =====  =========  ====================================================
Port                   Dir    Width      Description
=====================  =====  =========  ====================================================
``clk_i``              in     1          core clock, 575 MHz
``rst_ni``             in     1          core reset
``time_ns_i``          in     64         current time in nanoseconds, core clock domain
``mac0_clk_i``         in     1          port 0 MAC clock, 390.625 MHz
``mac0_rst_ni``        in     1          port 0 reset
``mac0_tdata_i``       in     64         port 0 stream data, byte 0 of a beat on bits 7:0
``mac0_tkeep_i``       in     8          port 0 byte enables, contiguous from bit 0
``mac0_tlast_i``       in     1          port 0 last beat of a frame
``mac0_tuser_i``       in     1          port 0 frame error, valid on the last beat
``mac0_tvalid_i``      in     1          port 0 beat valid
``mac0_tready_o``      out    1          port 0 ready, low only while the port is in reset
``mac1_*``             \-     \-         port 1, the same as port 0
``psel_i``             in     1          APB select
``penable_i``          in     1          APB enable
``pwrite_i``           in     1          APB write
``paddr_i``            in     12         APB byte address
``pwdata_i``           in     32         APB write data
``pstrb_i``            in     4          APB write strobes
``pprot_i``            in     3          APB protection, ignored
``prdata_o``           out    32         APB read data
``pready_o``           out    1          APB ready
``pslverr_o``          out    1          APB error
``dma_tdata_o``        out    64         record stream data
``dma_tkeep_o``        out    8          record stream byte enables, always all ones
``dma_tlast_o``        out    1          last beat of a record
``dma_tvalid_o``       out    1          record beat valid
``dma_tready_i``       in     1          record stream ready
``thr_tdata_o``        out    64         throttle stream data
``thr_tvalid_o``       out    1          throttle command valid
``thr_tlast_o``        out    1          throttle last beat, high with every beat
``thr_tready_i``       in     1          throttle stream ready
``irq_o``              out    1          interrupt, level, high while any enabled status bit is set
=====================  =====  =========  ====================================================

The MAC streams follow AXI4-Stream with ``tkeep`` all ones on every beat but
the last. The block never lowers ``mac*_tready_o`` outside reset, so the MAC
may hold ``tready`` as a constant. A frame is the beats up to and including
the one with ``tlast``, without the FCS.

Message format
--------------

Every message is 32 bytes. Multi-byte fields are big-endian. Bytes are
numbered from the start of the message.

=======  ============  ==========================================================
Bytes    Field         Meaning
=======  ============  ==========================================================
0        type, flags   bits 7:4 message type, bit 1 retransmission, bit 0 side
                       (0 bid, 1 ask), bits 3:2 ignored
1        session       session number
2-3      participant   participant number
4-5      symbol        symbol number
6-9      sequence      session sequence number
10-13    order ID      order identifier, unique within a session
14-17    price         price in ticks, unsigned
18-21    quantity      quantity, unsigned
22-29    timestamp     nanoseconds
30-31    CRC           CRC-16 over bytes 0 to 29
=======  ============  ==========================================================

The CRC is CRC-16/CCITT-FALSE: polynomial 0x1021, initial value 0xFFFF, no
reflection and no final XOR, computed over bytes 0 to 29 in order and stored
high byte first. The check value of the ASCII string ``123456789`` is 0x29B1.

=====  ==============  =====================================================================
Code   Type            Fields used
=====  ==============  =====================================================================
1      add             all
2      cancel          session, sequence, participant, symbol, side, order ID, timestamp
3      partial cancel  as cancel, and quantity (the amount removed)
4      replace         as cancel, and price and quantity (the order's new price and quantity)
5      execute         as cancel, and quantity (the amount executed), price ignored
6      heartbeat       session, sequence, timestamp
=====  ==============  =====================================================================

Other codes are unknown types. Fields that a type does not use are ignored.
A replace keeps the order ID, side and add time of the order.

Frame acceptance
----------------

A port accepts Ethernet II frames carrying IPv4 and UDP, with at most one
802.1Q tag (EtherType 0x8100) before the EtherType 0x0800. The checks below
are made on each frame. The first failing header check, in the order of the
table, drops the frame whole and counts it once under its cause.

=====  ====================  ===========================================================
Order  Counter               Condition
=====  ====================  ===========================================================
1      ``DISABLED``          the port's enable bit is clear when the frame starts
2      ``NOT_READY``         the core is in reset or initializing when the frame starts
3      ``RUNT``              the frame ends before the end of the UDP header
4      ``NOT_IP_UDP``        EtherType not 0x0800 after an optional tag, IP version not 4,
                             IHL below 5, or protocol not 17
5      ``IP_CHECKSUM``       the IPv4 header checksum, options included, does not verify
6      ``FRAGMENT``          the MF flag is set or the fragment offset is not zero
7      ``OVERSIZE``          the IPv4 total length is above 1,500
8      ``FILTERED``          destination MAC (when its filter is enabled), destination
                             IPv4 address or UDP destination port differs from the port's
                             configuration
=====  ====================  ===========================================================

A port takes its enable bit and the core's state through a synchronizer on
the MAC clock. A frame sees them as they were before the MAC clock edge ahead
of the one that takes its first beat, so a change applies to frames whose
first beat is taken at the second MAC edge after the change or later.

A frame that passes is counted under ``FRAMES``. Its UDP payload is
``UDP length - 8`` bytes from the end of the UDP header, and is cut into
32-byte messages from its first byte. Bytes after the end of the UDP datagram
(Ethernet padding) are ignored. Each message is passed to the core as soon as
its last byte arrives. At the end of the frame the following are counted, each
at most once per frame, and none of them recalls a message already passed:

=====================  ===================================================================
Counter                Condition
=====================  ===================================================================
``UDP_CHECKSUM``       the UDP checksum is not zero and does not verify
``FRAME_ERROR``        ``tuser`` was set on the last beat
``LENGTH``             the frame ends before the end of the UDP datagram, the UDP length
                       is below 8, or the UDP length exceeds the IPv4 total length less
                       the IPv4 header
``PARTIAL``            the datagram, or the part of it that arrived, ends in a partial
                       message, which is dropped
=====================  ===================================================================

Each port numbers the messages that it cuts from accepted frames, from zero
after the port's reset, as a 32-bit message index. A message that finds the
port's message FIFO full is dropped, counted under ``FIFO_FULL``, and its
index is not reused.

Core pipeline
-------------

Messages from both ports enter one pipeline of slots, at most one a core
cycle. A slot is empty, carries one message, or carries one command. The
merge takes messages from the two ports round-robin when both have one, and
leaves an empty slot after every message decoded as a replace, even one that
is rejected later. The merge pause bit stops messages only, so table commands
still enter the pipeline. While the merge is paused, the decoder of each port
goes on reading until it holds 4 messages of that port, and these are counted
under ``MESSAGES``. Behind them the port keeps up to 34 messages, 32 in its
message FIFO and one in each of the two registers after it, before further
messages are dropped under ``FIFO_FULL``. Frame counts that wait in the FIFO
take some of its 32 entries. Commands (resynchronization and
table access) are put into empty slots, so they are ordered with messages.

The interleaving of the two ports depends on the relation of the three
clocks. Everything after the merge is a function of the sequence of slots
that leave it. The merge output is therefore an internal interface that the
testbench may observe, at ``vq_top.merge_slot`` with its valid flag
``vq_top.merge_valid``: each message slot carries its port and message index.
The testbench uses it only to order the model's input. The value of
``time_ns_i`` in the cycle a slot leaves the merge is the time that slot's
skew check uses.

Every message that enters the core ends in exactly one of two ways: accepted
(an update of state) or rejected under one cause. A rejected message changes
no order, book or counter state, apart from the session's expected sequence
number as described below. The counters satisfy, at any time when the
pipeline is empty::

    MESSAGES(port 0) + MESSAGES(port 1) = ACCEPTED + sum of the reject counters

Checks and causes
~~~~~~~~~~~~~~~~~

The checks are made in the order of the table. The first that fails gives the
message's cause.

=====  ========================  ==========================================================
Order  Cause                     Condition
=====  ========================  ==========================================================
1      ``CRC``                   the message CRC does not verify
2      ``SESSION_RANGE``         session is 64 or more
3      ``DUPLICATE``             sequence below the session's expected number, retransmission
                                 flag clear
4      ``REPLAY``                retransmission flag set, and sequence below expected or the
                                 session unsynchronized
5      ``UNKNOWN_TYPE``          the type code is not 1 to 6
6      ``SYMBOL_RANGE``          symbol not below the symbol count (not for heartbeats)
7      ``PARTICIPANT_RANGE``     participant not below the participant count (not for
                                 heartbeats)
8      ``PRICE_RANGE``           add or replace price below the symbol's minimum or above its
                                 maximum price
9      ``QTY_RANGE``             add, partial cancel, replace or execute quantity zero or above
                                 the symbol's maximum quantity
10     ``TIME_SKEW``             timestamp above ``time_ns_i`` plus the configured skew, with
                                 ``time_ns_i`` sampled in the cycle the message leaves the merge
11     ``DUP_ORDER``             add of a key that is live in the order table
12     ``UNKNOWN_ORDER``         cancel, partial cancel, replace or execute of a key that is not
                                 live in the order table, on any symbol but the stale symbol
13     ``STALE_ORDER``           as 12, on the stale symbol
14     ``FIELD_MISMATCH``        participant, symbol or side differs from the stored order
15     ``OVER_RESTING``          partial cancel or execute quantity above the resting quantity
16     ``TABLE_FULL``            add whose 16 candidate entries and 64 stash entries all hold
                                 live orders
=====  ========================  ==========================================================

Sequence rules
~~~~~~~~~~~~~~

Each of the 64 sessions is unsynchronized, in sequence or gap-open, and holds
its expected sequence number. The rules are applied to every message that
passes checks 1 and 2, whatever its later checks give, so that a rejected
message never opens a false gap.

======================================  ==================================================
Case                                    Action
======================================  ==================================================
unsynchronized, retransmission flag     expected becomes sequence + 1 (sequence for a
clear                                   heartbeat), state in sequence
unsynchronized, retransmission flag     rejected as replay, no change
set
sequence equals expected                expected becomes sequence + 1 (unchanged for a
                                        heartbeat)
sequence above expected                 gap: ``GAPS`` counted, state gap-open, expected
                                        becomes sequence + 1 (sequence for a heartbeat)
sequence below expected                 rejected as duplicate (retransmission flag clear)
                                        or replay (flag set), no change
======================================  ==================================================

Comparisons are unsigned on 32 bits. A retransmitted message never
synchronizes a session, because its number may be older than messages that
the session has already applied.

A gap-open session stays gap-open until software resynchronizes it. A session
resynchronization carries a start flag and a start number (see Table
commands). The command data registers keep the values of earlier commands,
so software must write the start flag for every session resynchronization.
With the flag clear the resynchronization makes the session unsynchronized
and sets its expected number to zero. With the flag set it puts the session
in sequence with the start number as its expected number. Either form clears
the session's row of the session-symbol map. When the session is in sequence
at the resynchronization, every symbol in its row is quarantined first,
because a message lost just before the resynchronization would otherwise
never open a gap. A gap-open session has quarantined its row already, and a
resynchronization of it or of an unsynchronized session quarantines nothing.
A symbol resynchronization leaves the map unchanged.

After a resynchronization with the start flag the session follows the table
above as a session in sequence. A message below the start number is a
duplicate, or a replay when its retransmission flag is set, a message equal
to it is in sequence, and one above it opens a gap. Heartbeats are treated
in the same way.

A copy of a message that the session has already applied can still be on
its way through the other port when the session is resynchronized. Such a
copy is not a retransmission. After a resynchronization without the start
flag it synchronizes the session on its own number and is applied a second
time, and its symbols are quarantined only if a later live message opens a
gap. A session carried on both ports must therefore be resynchronized with
the start flag, and the start number must be above every number that the
session has applied (the exchange's recovery point for the session is such
a number). The late copy is then rejected as a duplicate.

The block does no A/B feed arbitration. A session
carried on both ports is deduplicated by sequence number, so a message lost on
the port that delivers first opens a gap even when the other port brings it
later.

Quarantine. Each session has a row of the session-symbol map with a bit per
symbol, set by every event on that symbol that passes checks 1 to 10. When a session opens a gap,
every symbol in its row and the symbol of the gap message (when it passes
checks 1 to 10) are quarantined,
and every later event of a gap-open session that passes checks 1 to 10
quarantines its symbol.
A symbol stays quarantined until a symbol resynchronization.

Stream time and panes
~~~~~~~~~~~~~~~~~~~~~

Stream time is the largest timestamp of the messages that pass checks 1 to
10, heartbeats included. In this section such a message is called accepted by
the sequencer. Pane boundaries are placed in stream time. The sequencer holds the
pane number ``N`` (32 bits, 0 after reset) and the end of the current pane
``E``. Let ``P`` be the pane width from the active configuration.

* Before the first accepted message after reset or after a window restart, the
  pane is unphased. The first accepted message with timestamp ``t`` sets
  ``E = t + P`` and leaves ``N``.
* An accepted message with ``t >= E`` crosses ``k`` boundaries, where ``k`` is
  the number of ``j`` in 0 to 15 with ``t >= E + j * P``. If ``t < E + 15 * P``
  then ``k < 16`` and ``N`` grows by ``k`` and ``E`` by ``k * P``. Otherwise ``N``
  grows by 16, which empties every window, and ``E`` becomes ``t + P``.
* Each slot carries the pane number after its own message is applied.
  A message with ``t < E`` counts in the current pane.

A window is the 16 panes ``N - 15`` to ``N``. A windowed count at an event is
the number of counted events whose pane lies in the event's window, including
the event itself. The window length is 16 times the pane width, from 100 us
to 1 s, so ``P`` is from 6,250 to 62,500,000 ns.

Order table
~~~~~~~~~~~

An order's key is its session and order ID. An add stores the symbol,
participant, side, price, quantity and the low 32 bits of the add timestamp.
Cancel removes the order. Partial cancel and execute reduce its quantity, and
remove it when the quantity reaches zero. Replace moves the order to the new
price with the new quantity. Each update gives the book one operation, or two
for a replace (remove at the old price, then add at the new).

The entries are held in 4 ways, each of 8,192 buckets of 4 entries, and a
64-entry stash. Way ``w`` places key ``(s, id)`` in bucket::

    k      = id XOR (s << 26)                      (32 bits)
    h_w(k) = ((k * A_w) mod 2^32) >> (32 - B)      (B = 13 full, 8 reduced)

with ``A_0 = 0x9E3779B1``, ``A_1 = 0x85EBCA77``, ``A_2 = 0xC2B2AE3D`` and
``A_3 = 0x27D4EB2F``. The four buckets of a key are its candidate buckets, and
their 16 entries its candidate entries. An entry is live when it holds an
order whose generation equals the current generation of the order's own
stored symbol, and stale when it holds an order of any other generation.
Every entry that is not live is free, and a key is found only in a live
entry. An add takes a free candidate entry if there is one, otherwise a free
stash entry. Background relocation moves stash entries into the ways.

An add is refused with ``TABLE_FULL`` only when, as it is decided, all 16 of
its candidate entries and all 64 stash entries hold live orders. Which entries
are taken depends on where relocation has placed the orders, which is not
specified, so the outcome is fixed only by these bounds:

* The add is refused when at least 80 live orders have the same four
  candidate buckets as the new order. None of them can be placed anywhere
  else, so the candidate entries and the whole stash are taken.
* The add can be refused only when at least 16 live orders have a candidate
  bucket equal to one of the new order's four (same way and bucket) and at
  least 80 orders are live in all. Otherwise it is accepted.

The ``STASH_FULL`` interrupt is raised when every stash entry has come to
hold a live order. It has been raised at least once by the time 80 live orders share
one set of four candidate buckets, and it can be raised only while at least
64 orders are live. ``RELOCATIONS`` counts the moves of a stash entry into a
free way entry. An exchange of a stash entry with a live way entry, and the
removal of a stale stash entry, are not counted.

Relocation works in idle slots, and shares them with the scrubber. A slot is
idle for the table unless it carries an add, cancel, partial cancel, replace
or execute that no check before the table's own has rejected, a table read
of ``TBL_ORDER`` or ``TBL_SYMBOL``, or a symbol resynchronization. The empty
slot behind a replace is idle. Each relocation step takes one idle slot and
is written into the table 7 cycles later.

A relocation begins when an add places an order in the stash. Each step
either moves the order into a free candidate entry, which ends the
relocation, or exchanges it with a live order of one of its candidate
entries, and the relocation goes on with that order in the same stash entry.
A relocation that has made 12 exchanges and still finds no free candidate
entry parks its entry. The park is one more step and ends the relocation, so
a relocation ends within 13 steps. A parked entry begins a new relocation
when a way entry is freed, a scrub step removes an entry or a symbol
resynchronization is applied. A relocation also ends when its order is
removed by an event or is found stale.

A stash entry waits for a step while it holds an order, is not parked and has
no step in flight. A waiting entry lets at most 128 idle slots pass (two for
each stash entry) and takes the next one. The count starts in the cycle after
the order was written into the entry, after the entry's previous step was
written, or when its park ended. With at least one idle slot in every N
cycles, an order placed in the stash therefore takes its first relocation step
within 129 × N cycles.

Below 90% load with random keys (117,964 live orders at full size) the table
is to refuse no add. This is a target, not a rule, and ``make test-order``
measures it at both sizes.

Symbol resynchronization increments the symbol's 4-bit generation, so its
orders are no longer live. The symbol of the latest symbol resynchronization
since reset is the stale symbol, and there is none before the first. A
cancel, partial cancel, replace or execute whose key is not live is rejected
with ``STALE_ORDER`` when its message carries the stale symbol, and with
``UNKNOWN_ORDER`` otherwise. The cause does not depend on whether an old entry
of the key is still in the table. A background scrubber removes the entries
that are not live. A symbol resynchronization command waits in the command
register until the scrubber, and the pattern tracker's scrubber over both
pair tables, have each finished one pass after the previous symbol
resynchronization.

Book
~~~~

The book holds, per symbol and side, the aggregate quantity at each price
with live orders. The best bid is the highest bid price with a non-zero
aggregate and the best ask the lowest ask price. Each side keeps a window of
256 consecutive ticks and an overflow of 32 levels for prices outside it. The
window follows the best price in the background.

A symbol becomes suspect when any of these happens on it:

* a message rejected with ``DUP_ORDER``, ``FIELD_MISMATCH``, ``OVER_RESTING``
  or ``TABLE_FULL`` (``UNKNOWN_ORDER`` and ``STALE_ORDER`` do not, because the
  book is unchanged and a lost add already shows as a gap)
* a level that cannot be placed (counted under ``OVERFLOW_FULL``)
* a level aggregate above 2^32 - 1 (counted under ``AGG_OVERFLOW``), in which
  case the add is accepted and its order stored but the level is left
  unchanged
* an accepted event that finds the symbol crossed (best bid at or above best
  ask, after the event's own operation) when it has been crossed since a
  stream time more than the configured cross grace before the event's stream
  time (every such event is counted under ``CROSSED``)

An add whose level cannot be placed is accepted and its order stored, like an
add that would overflow its aggregate. A later removal of such an order
subtracts its quantity from the level where the level exists, removing the
level when it drains, and changes nothing where its level was never placed.
The symbol stays suspect.

The crossing time is recorded by the first operation that crosses the symbol
and cleared by any operation that leaves it uncrossed. The crossing state is
updated after every book operation except the first half of a replace, whose
second half uses the replace slot's stream time, and ``CROSSED`` counts
operations. The grace covers the skew between ports, so a cancel and a
crossing order on different ports do not make a healthy symbol suspect. A
suspect symbol is still updated. Suspect and quarantined symbols raise no
alerts and count no quotes away from the touch. Symbol resynchronization
clears both sides of the book, the crossing time, the suspect flag and the
quarantine bit.

Window placement. The window of a side covers the prices from its anchor to
the anchor + 255. The anchor is 0 after reset and after a symbol
resynchronization, and it always lies within 0 to 2^32 - 256. The target of a
side with a best price is the best price - 191 for bids and the best price -
64 for asks, limited to that range. A side without a best price has no target,
and its window stays where it is.

Every level of a side is held either at its tick in the window or in the
overflow, never in both. An add places a new level in the window when its
price lies in the window as the add is applied, and in the overflow otherwise.
An add of a new price outside the window while the side already holds 32
levels outside the window is not placed: the symbol becomes suspect and
``OVERFLOW_FULL`` is counted. No other operation and no move of the window
ever fails to place a level.

A move starts after a book operation (add or subtract, either half of a
replace included) that leaves the side with a best price and its anchor more
than 32 ticks from the target. The window then moves as if one tick at a time
until the anchor equals the target of the side's current state. Moving the
anchor up by one tick takes the price at the old anchor out of the window and
brings the price at the new anchor + 255 in. Moving it down takes the old
anchor + 255 out and brings the new anchor in. A level whose price leaves the
window goes to the overflow, and a level in the overflow whose price enters
goes to its tick. A one-tick move that would take a level out and bring none
in while the side already holds 32 levels outside the window is never made,
and the move stops short at the anchor before it. The settled anchor is
therefore the target, or else the first such stop on the way from the old
anchor to the target, whatever the timing. A move also ends when its side
loses its best price or its symbol is resynchronized.

A settled window stays where it is until an operation on the side leaves the
anchor more than 32 ticks from the target, which starts a new move. Room that
appears in the overflow therefore restarts a move that stopped short only
through such an operation, which may be the one that made the room. While a
move is under way and the target stays the same, the anchor moves
monotonically from the old anchor toward the target and never passes it, and
an operation on the side meets the window wherever the move has taken it. When
an operation changes or removes the target during a move, at most one more
step, of one tick, is made toward the old target, and the move then runs to
the new target or ends.

Moves are made in steps, in slots that are free for the book. A slot is free
when it carries no book operation, no symbol resynchronization and no level
or overflow read. Each step moves the anchor to the nearest of the target,
the first anchor at which a level leaves the window and the first at which a
level in the overflow enters it, and a step takes one level out and brings
one in when both fall on the same anchor. A step that ends at a stop short
moves no level. A move of ``S`` steps that takes ``L`` levels out and brings
``E`` in has ``S <= L + E + 1``, and since a side holds at most 32 levels
outside the window, ``S <= 65``. When no other side is moving or waiting to
move and no further operation reaches the side:

* the first step enters the book no later than the first free slot at least
  8 cycles after the operation that started the move,
* every later step enters no later than the first free slot at least 8 cycles
  after the step before it,
* with every slot free, the move is complete within ``8 * S`` cycles of that
  operation (520 for 65 steps), and every slot that enters the book later
  meets the settled window.

The longest move, 65 steps, was complete 516 cycles after its last operation
in ``make test-book``. An operation on the side that reaches the book between
the plan of a step and the step cuts that step to one tick, so a side that
takes operations while it moves can need one step per tick. The book moves
one side at a time. A side whose move starts while another side is moving
waits, and the book takes waiting sides in turn, at most 16 steps each before
it serves the next waiting side, so the bound grows by the steps made for the
sides served before it.

Participant counters
~~~~~~~~~~~~~~~~~~~~

Every accepted event other than a heartbeat is counted for its participant
in six windowed lanes:

==============  ===========================================================================
Lane            Events counted
==============  ===========================================================================
messages        every accepted add, cancel, partial cancel, replace and execute
adds            adds
cancels         cancels and partial cancels
executions      executes
fleeting        cancels (not partial) with ``(t - add time) mod 2^32`` below the fleeting
                lifetime, where ``t`` is the low 32 bits of the cancel's timestamp
away            adds on a symbol that is neither suspect nor quarantined, where the side
                had a best price before the add and the add's price is more than the away
                distance behind it (bid: best - price > distance, ask: price - best >
                distance)
==============  ===========================================================================

Sketch
~~~~~~

The sketch key is ``(participant << 16) | symbol`` in symbol keying and
``(participant << 16) | session`` in session keying. Row ``r`` maps key ``k``
to column::

    c_r(k) = ((k * (seed_r | 1)) mod 2^32) >> (32 - W)    (W = 12 full, 8 reduced)

Every accepted event other than a heartbeat updates the sketch. Each row
holds per column a pane tag, 16 pane counters and their running total, with
the window semantics above. Conservative update is applied to the current
pane: of the four rows' current-pane counters of the key, those equal to the
smallest are incremented. The estimate is the smallest of the four rows'
running totals after the update. It is never below the exact windowed count
of the key.

A change of seeds or key mode restarts the sketch alone. Until 16 panes after
the restart, the reported estimate is the sketch estimate plus the
participant's message count in panes before the restart that are still in the
window. It bounds the pair's count from above, and the accuracy target does
not apply in that window.

Heavy hitters
~~~~~~~~~~~~~

The heavy-hitter tracker is specified in the heavy-hitter chapter of the
microarchitecture description. The rank that a ``TBL_HEAVY`` read returns is
the value the tracker's replacement uses. After a pane advance it keeps the
counts of the panes that left the window until a background re-rank reaches
the slot, at a point in the event stream that the chapter defines.

Spoofing and layering
~~~~~~~~~~~~~~~~~~~~~

The pattern tracker looks for a participant that rests orders on one side of
a book without meaning to trade them, trades on the other side, and then
pulls the resting orders. It keeps an episode per participant ``p``, symbol
``s`` and trade side ``B``. An execution of one of ``p``'s orders on side
``B`` opens or extends the episode, and ``p``'s cancels and replaces on the
other side ``A`` are counted against it while it is open. Spoofing is a large
pulled quantity against a small traded one. Layering is a pulled quantity
spread over several price levels.

Tracker clock. Episode times are kept on a clock ``C`` of the tracker, 0
after a core reset. When a message raises stream time from ``T`` to ``T'``,
``C`` grows by ``min(T' - T, 2^30)`` ns, and no other slot changes it. The
pattern and ignition windows are below 2^30 ns, so a limited step closes
every open episode, and within an open episode differences of ``C`` are differences of
stream time. The outcomes below are those of exact arithmetic on ``C``.

An episode holds its start ``S``, last trade ``L``, deadline ``D``, the
symbol generation ``g`` at its opening, the traded quantity ``X``, the
pulled quantity ``Q``, the pulled order count ``N``, a 32-bit level map
``M`` and two fired bits, one for each pattern class. It is open when it has
been opened, ``C <= D``, and ``g`` equals the current generation of ``s``.
Otherwise it is closed, and a closed episode holds nothing. ``W`` is the
pattern window ``PATTERN_NS`` of the active configuration at the event.

The tracker sees every accepted add, cancel, partial cancel, replace and
execute. Adds change no spoofing episode. An event on a symbol that is suspect or
quarantined, with the flags after the event's own updates as for alert
suppression, changes no episode and raises no pattern class.

=========  ===============================================================================
Event      Effect on the episode ``(p, s, B)``
=========  ===============================================================================
trade      An execute of ``p``'s order on side ``B``, quantity ``q``. When the episode is
           open and ``C - S <= W``, then ``X = min(X + q, 2^32 - 1)``, ``L = C`` and
           ``D = C + W``. Otherwise the episode is opened anew with ``S = L = C``,
           ``D = C + W``, ``g`` the symbol's current generation, ``X = q``, ``Q``,
           ``N`` and ``M`` zero and both fired bits clear.
pull       A cancel, partial cancel or replace of ``p``'s order on side ``A``, the side
           opposite ``B``. Nothing happens unless the episode is open. The event
           withdraws ``w`` as defined below. When ``w > 0``, then
           ``Q = min(Q + w, 2^32 - 1)``, ``N = min(N + 1, 65535)``, bit ``P mod 32``
           of ``M`` is set, and the class tests are made.
=========  ===============================================================================

A price ``x`` is within the layer distance when side ``A`` had a best price
``b`` before the event (before the first book operation of a replace) and
``x + LAYER_TICKS >= b`` for a bid or ``x <= b + LAYER_TICKS`` for an ask,
compared without wrap. A price better than the best is therefore within it.
With the stored price ``P`` and resting quantity ``R`` of the order before the
event:

==============  =================================================================================
Event           Withdrawn quantity ``w``
==============  =================================================================================
cancel          ``R`` when ``P`` is within the distance, else 0
partial cancel  the cancelled quantity when ``P`` is within the distance, else 0
replace         0 when ``P`` is not within the distance. Otherwise ``R`` when the new price is
                not within it, else ``R`` minus the new quantity when that is positive, else 0
==============  =================================================================================

Requoting at the touch therefore withdraws nothing, and an event that
withdraws nothing marks no level.

After every counted pull the enabled pattern classes are tested on the
episode's totals after the pull. A class whose fired bit is set is not
tested again in the episode.

=======  ===================================================================
Class    Test
=======  ===================================================================
spoof    ``Q >= SPOOF_MIN`` and ``Q * SPOOF_DEN > X * SPOOF_NUM``
layer    at least ``LAYER_LEVELS`` bits of ``M`` set and ``Q >= LAYER_MIN``
=======  ===================================================================

A class that passes is raised by the event and its fired bit is set, whether
or not the alert engine then queues a record. A pattern alert that is
suppressed by the rate limit or dropped on a full alert FIFO is therefore
counted under its cause and not raised again in its episode, unlike the rate
classes, which are raised again by the next qualifying event. The pattern
classes have no on and off state bits. A disabled class is not tested and
its fired bit stays as it is. An episode opened before a symbol
resynchronization is closed after it.

Pair table. The episodes are held in a table of 4 ways per set. A way holds
one pair and its two episodes, one per trade side. A way whose episodes are
both closed is free, whether or not the tracker has cleared it. The set of
pair ``(p, s)`` is::

    k        = (p << 16) | s                               (32 bits)
    set(k)   = ((k * 0xCC9E2D51) mod 2^32) >> (32 - Z)     (Z = 11 full, 6 reduced)

The pair's way is the way of its set that holds ``(p, s)`` and is not free.
There is at most one. A pull of a pair without a way changes nothing. A trade
of a pair without a way takes the lowest free way of the set. When no way is
free it takes the way whose deadline is earliest, the deadline of a way being
the later of its open episodes' deadlines, and the lowest such way on a tie.
The episodes of the way taken are discarded, which is counted under
``PATTERN_EVICTIONS`` when any of them was open. The new pair's other episode
starts closed.

Every outcome above is a function of the slots alone. The initialization
sweep after a core reset clears the whole table. The scrubber that keeps
stored times in range is described under Momentum ignition, and it changes
no outcome.

Momentum ignition
~~~~~~~~~~~~~~~~~

Momentum ignition is a participant leading the price away with orders that
improve the best price of one side, so that others follow, and then trading
its resting orders on the other side once that side has moved too. The
tracker keeps an episode per participant ``p``, symbol ``s`` and direction
``u``. Direction up (``u = 0``) drives on the bid and exits on the ask.
Direction down (``u = 1``) drives on the ask and exits on the bid. The
direction therefore equals the side code of its drive side.

An episode holds its start ``S``, deadline ``D``, the symbol generation ``g``
at its opening, the drive reference ``R``, the exit reference ``Rx`` with its
valid bit ``Rv``, the peak ``K`` (prices of 32 bits), the drive count ``V`` (16 bits), the exit
quantity ``E`` (32 bits) and one fired bit. It is open or closed by the rule
for spoofing episodes, on the same tracker clock ``C``, and a closed episode
holds nothing. ``W`` is the ignition window ``IGN_NS`` of the active
configuration at the event. Events on a suspect or quarantined symbol change
no episode, as described under Spoofing and layering.

Adds and replaces can be drives and executes can be exits. Cancels and
partial cancels change no momentum episode. With ``b`` the best price of side
``d`` before the event (before the first book operation of a replace):

=======  ===============================================================================
Event    Effect on the episode ``(p, s, u)``
=======  ===============================================================================
drive    An add of ``p`` on side ``d`` at price ``x``, or a replace of ``p``'s order on
         side ``d`` with new price ``x``, where side ``d`` had a best price and ``x``
         is better than ``b`` (bid: ``x > b``, ask: ``x < b``). The direction is
         ``u = d``. When the episode is closed it is opened with ``S = C``,
         ``D = C + W``, ``g`` the symbol's current generation, ``R = b``, ``K = x``,
         ``V = 1``, ``E = 0`` and the fired bit clear. ``Rx`` is the exit side's best
         price before the event with ``Rv`` set, or zero with ``Rv`` clear when that
         side had no best price. When the episode is open and ``C - S <= W``, then
         ``V = min(V + 1, 65535)``, ``D = C + W``, and ``K = x`` when ``x`` is beyond
         ``K`` in direction ``u`` (up: ``x > K``, down: ``x < K``). When the episode
         is open and ``C - S > W``, nothing changes.
exit     An execute of ``p``'s order on the exit side of direction ``u``, with executed
         quantity ``q`` and stored price ``P``. Nothing happens unless the episode is
         open. The exit is counted when ``Rv`` is set and ``P >= Rx + IGN_TICKS`` (up)
         or ``P + IGN_TICKS <= Rx`` (down), compared without wrap. A counted exit
         sets ``E = min(E + q, 2^32 - 1)`` and makes the class test. An exit that is
         not counted changes nothing.
=======  ===============================================================================

A side without a best price gives no drive. A drive more than one window
after the start leaves the episode to close at its deadline, so an episode
lasts at most two windows, and the next drive after that opens a new one.
The exit is measured against the exit side's best at the opening, because
quotes that only narrow the spread must not count as a move.

After every counted exit the momentum class is tested on the episode after
the exit, when the class is enabled and the fired bit is clear:

=========  ===================================================================
Class      Test
=========  ===================================================================
momentum   ``V >= IGN_DRIVES``, ``E >= IGN_MIN``, and ``K - R >= IGN_TICKS`` up
           or ``R - K >= IGN_TICKS`` down
=========  ===================================================================

A pass raises the class at the event and sets the fired bit, whether or not
the alert engine then queues a record, as for the spoof and layer classes.
Episodes are kept whether or not the class is enabled.

``IGN_NS`` is meant to be at most 1 s. Any larger value that the field holds,
up to 2^30 - 1 ns, is used as written. An episode then lasts at most
2 x (2^30 - 1) ns, and a limited step of the tracker clock still closes every
open episode.

Momentum pair table. The episodes are held in a table of their own, with the
sets, ways and set function of the spoofing pair table and its own tags. A
way holds one pair and its two episodes, one per direction, and is free when
both are closed. Only a drive allocates. It takes a way by the rules of the
spoofing table, with the drive in place of the trade and
``MOMENTUM_EVICTIONS`` in place of ``PATTERN_EVICTIONS``. An exit of a pair
without a way changes nothing. No drive takes a way of the spoofing
table, so every spoofing outcome is what it would be without this class. The
initialization sweep after a core reset clears both tables.

Scrubber. A background scrubber keeps stored times in range. Each visit
takes one set of the spoofing table and the same set of the momentum table,
and clears every closed episode of every way of both, including a closed
episode beside an open one in the same way. It takes the sets in turn and
changes no outcome. A slot is idle for the scrubber when it carries no
accepted add, cancel, partial cancel, replace or execute and no read of
table 10 or 11. The scrubber visits a set in every idle slot, and may visit
in other slots too, so a pass ends within as many idle slots as the table
has sets (2,048 full, 64 reduced) after it starts. A symbol
resynchronization waits, as described under Order table, until the scrubber
has made one whole pass over both tables after the previous symbol
resynchronization, so that a generation cannot come round to an old episode.
The tracker's part of that wait lasts at most two passes (4,096 idle slots
full, 128 reduced), and the order table's scrubber can make the whole wait
longer.

Alerts
~~~~~~

Every accepted event other than a heartbeat is tested for its participant
with the counts after the event. ``M``, ``A``, ``C``, ``X`` and ``F`` are the
participant's windowed messages, adds, cancels, executions and fleeting
cancels, and ``S`` is the pair estimate. Products are exact.

==========  ========================================  ========================================
Class       On test                                   Off test
==========  ========================================  ========================================
rate        ``M > RATE_ON``                           ``M <= RATE_OFF``
cancel      ``C * DEN > X * ON_NUM`` and              not (``C * DEN > X * OFF_NUM`` and
            ``C >= CANCEL_MIN``                       ``C >= CANCEL_MIN``)
order       ``A * DEN > X * ON_NUM`` and              not (``A * DEN > X * OFF_NUM`` and
            ``A >= ORDER_MIN``                        ``A >= ORDER_MIN``)
fleeting    ``F > FLEET_ON``                          ``F <= FLEET_OFF``
pair        ``S > PAIR_ON``                           ``S <= PAIR_OFF``
==========  ========================================  ========================================

The pattern classes of the tracker (spoof, layer and momentum) join these
five in the event's mask when the tracker raises them, as described under
Spoofing and layering and under Momentum ignition.

The suspect and quarantine flags are those after the event's own updates,
for the away lane and for alert suppression alike. Each participant has a
state bit per class (the pair class keeps its bit per sketch key, as the
alert chapter of the microarchitecture describes). For each enabled class whose bit
is set, a passing off test clears the bit. The classes that are enabled, whose
bit was clear before the event and whose on test passes, and the pattern
classes that the tracker raised at the event, form the event's mask. When the
mask is not zero:

#. If the symbol is suspect or quarantined, the alert is counted under
   ``SUPPRESSED_SYMBOL``.
#. Otherwise, if the participant's rate limit allows no alert, it is counted
   under ``SUPPRESSED_RATE``.
#. Otherwise, if the alert FIFO is full, it is counted under
   ``ALERT_DROPPED``.
#. Otherwise one alert record is queued with the mask, the state bits of the
   mask's rate classes are set, and ``ALERTS`` is counted.

The bits are set only when a record is queued, so an alert that was
suppressed is raised by the next qualifying event. The rate limit is a token
bucket of depth ``TOKEN_DEPTH`` refilled one token per ``TOKEN_NS`` of stream
time, computed as a virtual schedule: each participant holds a time ``T``
(0 after reset). An alert at stream time ``t`` is allowed when
``t + (TOKEN_DEPTH - 1) * TOKEN_NS >= T``. ``T`` becomes
``max(T, t) + TOKEN_NS`` only when the record is queued. A depth of zero
allows no alert.

The alert is measured from the last byte of the message at the MAC port to
the first beat of its record on the DMA stream, and is at most 120 core
cycles while the alert FIFO holds no more than 3 records ahead of it and the
DMA stream takes every beat. An alert record is 12 beats long, and the stream
sends one beat a cycle.

Records
-------

Records are sequences of 64-bit beats with ``tlast`` on the last. Beat 0 of
every record is a header with the record type in bits 63:56 and the record
length in beats in bits 55:48. The stream takes alert records first at every
record boundary, so an alert waits for at most one statistics record in
progress. A record that finds its FIFO full is dropped and counted. The core
never waits for the DMA stream.

The alert FIFO holds 8 records. An alert record holds its entry from the
cycle it is queued until its last beat has been taken, so the record on the
stream is one of the 8. The statistics FIFO holds 16 records, counting the one
on the stream, and a pane record finds it full when 16 statistics records
queued before it have not had their last beat taken in the cycle it is
queued. Heavy-hitter records are taken only while two entries are free, and
the records of a round not yet offered at the next pane advance are dropped
and counted under ``STATS_DROPPED``. A record that is waiting in either FIFO when the last
beat of the record before it is taken has its first beat on the stream in the
next cycle.

Alert record, type 0x01, 12 beats:

====  =================================================================================
Beat  Contents
====  =================================================================================
0     63:56 type, 55:48 length, 47:40 class mask, 31:16 participant, 15:0 symbol
1     63:56 session, 55:52 message type, 31:0 sequence
2     63:32 order ID, 31:0 pane number
3     message timestamp
4     detection time, ``time_ns_i`` when the record is queued
5     63:32 messages, 31:0 adds
6     63:32 cancels, 31:0 executions
7     63:32 fleeting, 31:0 away
8     63:32 pair estimate, 31:0 zero
9-11  evidence of the episode that raised a pattern class, below
====  =================================================================================

The class mask has bit 0 rate, 1 cancel, 2 order, 3 fleeting, 4 pair, 5 spoof,
6 layer and 7 momentum. Beats 9 to 11 give the episode that raised a pattern
class, after the event, and are zero when the mask holds no pattern class.
Pulls raise spoof and layer and counted exits raise momentum, so one event
raises pattern classes of one kind only.

====  ==========================================  ==========================================
Beat  Spoof and layer                             Momentum
====  ==========================================  ==========================================
9     63:32 traded quantity ``X``, 31:0 pulled    63:32 drive reference ``R``, 31:0 exit
      quantity ``Q``                              reference ``Rx``
10    63:48 pulled orders ``N``, 40 trade side,   63:32 peak ``K``, 31:0 exit quantity ``E``
      37:32 bits set in ``M``, 31:0 level map
      ``M``
11    ``C - L``, the time since the episode's     63:48 drive count ``V``, 40 direction
      last trade in ns                            ``u``, 31:0 ``C - S``, the time since the
                                                  episode's start in ns
====  ==========================================  ==========================================

Pane record, type 0x02, 5 beats, queued for every slot that advances the pane
number when pane statistics are enabled:

====  =================================================================================
Beat  Contents
====  =================================================================================
0     63:56 type, 55:48 length, 31:0 new pane number
1     stream time
2     63:32 zero, 31:0 accepted events (not heartbeats) in the window before the
      advancing event is counted
3     63:32 accepted count, 31:0 rejected count, both since core reset, before the
      advancing message
4     zero
====  =================================================================================

Heavy-hitter record, type 0x03, 4 beats, sent while heavy-hitter statistics
are enabled, one per occupied slot at each pane advance, behind that advance's
pane record when one is queued:

====  =================================================================================
Beat  Contents
====  =================================================================================
0     63:56 type, 55:48 length, 47:32 slot, 31:0 pane number
1     31:0 key
2     31:0 windowed exact count
3     zero
====  =================================================================================

Throttle output
---------------

The throttle output tells the exchange's order gateway to slow the order
entry of a participant that the block has found abusing the market. The
gateway enforces the limit, and the block decides it and keeps each
participant's state. Each participant has a throttle level from 0 (open) to
3, and the gateway limits a participant at level ``L`` to the rate cap of that
level. The block sends the caps to the gateway in a command of their own, so
the gateway needs no configuration of its own.

Stream
~~~~~~

The throttle stream is a 64-bit AXI4-Stream master in the core clock domain.
Every command is one beat with ``thr_tlast_o`` set. Once ``thr_tvalid_o`` is
high, it stays high and ``thr_tdata_o`` stays unchanged until the beat is
taken with ``thr_tready_i``. Commands wait in a FIFO of 16 entries, counting
the one on the stream, and the block never waits for the gateway.

=====  ================  ===========================================================
Code   Kind              Sent
=====  ================  ===========================================================
0      release-all       first after every core reset, and for a software release-all
1      caps              second after every core reset, at every configuration load
                         that changes a cap, and for a software refresh
2      raise             when a trigger raises the participant's level
3      release           when the sweep finds that the participant's throttle has
                         ended
4      set               for a software set or release of the participant
5      resend            for a deferred entry, and for every entry above level 0
                         during the refresh pass
=====  ================  ===========================================================

Every command carries a 16-bit sequence number in bits 15:0. It is 0 for the
first command after a core reset and counts every command in the order the
commands enter the FIFO, wrapping from 0xFFFF to 0.

=====  ===================================================
Bits   Level command (codes 0, 2, 3, 4 and 5)
=====  ===================================================
63:60  code
59:58  zero
57:56  new level
55:48  classes
47:32  zero
31:16  participant
15:0   sequence number
=====  ===================================================

=====  ===================================================
Bits   Caps command (code 1)
=====  ===================================================
63:60  code
59:58  zero
57:44  cap of level 1
43:30  cap of level 2
29:16  cap of level 3
15:0   sequence number
=====  ===================================================

A release-all has level 0, classes 0 and participant 0. The classes of a
raise are its trigger mask, with the bits of the class mask of the alert
record. A resend carries the classes that the entry holds. A release and a
set carry classes 0. The caps are 14-bit figures in the gateway's own unit,
which the block only passes on.

Triggers
~~~~~~~~

Every accepted event other than a heartbeat is tested for a trigger at the
alert engine's evaluation. Its trigger mask holds:

* each rate class (rate, cancel, order, fleeting, pair) whose on test under
  Alerts passes at the event, whatever the participant's state bit for the
  class,
* each pattern class (spoof, layer, momentum) that the tracker raised at the
  event,

limited to the classes set in both ``CLASS_ENABLE`` and ``THR_CLASS``. The
mask is zero when the event's symbol is suspect or quarantined, as for alert
suppression. From the event slot that restarts the sketch (a change of
a seed or of ``KEY_MODE``, also at an epoch that changes ``PANE_NS``) up to the last slot whose pair estimate is padded,
that is every slot whose pane number is below the restart slot's plus 16, the
pair class is left out of the mask, although it can still raise an alert.
The alert rate limit, the alert FIFO and the DMA stream do not change the
mask. An event with a mask other than zero is a trigger. While the throttle
is disabled (``THR_CTRL`` bit 0 clear in the active configuration), triggers
have no effect.

Entries and levels
~~~~~~~~~~~~~~~~~~

Each participant has an entry that holds its level, the end of its throttle
``T_end``, the end of its hold-off ``T_hold`` (both 64-bit stream times in
ns), the classes of its last raise and a deferred bit. ``D`` and ``H`` are
``THR_DURATION`` and ``THR_HOLD`` of the active configuration, converted from
microseconds to nanoseconds, and ``Lmax`` is its maximum level (a maximum of
0 acts as 1). ``t`` is the stream time carried by the slot. An entry whose
level is above 0 and whose ``T_end <= t`` has ended, and reads as level 0 from
that slot on, whether or not the sweep has released it yet. At a trigger:

========================================  ===============================================
Entry before the trigger                  Effect
========================================  ===============================================
level 0 or ended, ``t >= T_hold``         level 1, ``T_end = t + D``, ``T_hold = t + H``,
                                          classes from the mask, a raise command
level 0 or ended, ``t < T_hold``          nothing
level above 0, ``t >= T_hold``,           level one higher, ``T_end = max(T_end, t + D)``,
level below ``Lmax``                      ``T_hold = t + H``, classes from the mask, a raise
                                          command
level above 0, otherwise                  ``T_end = max(T_end, t + D)``, no command
========================================  ===============================================

A throttle therefore lasts ``D`` after the participant's last trigger, a raise
never brings its end forward, and persistent abuse climbs one level per
hold-off. A lower ``Lmax`` lowers no present level. ``H`` should be set no
shorter than the window, because windowed counts stay above their thresholds
for up to a window after the abuse stops. Sums are on 64 bits, so no time
wraps while stream time stays more than 2^42 ns below 2^64. While no message arrives at all, heartbeats included, stream
time stands still and no throttle ends.

Sweep
~~~~~

A sweep visits the entries in turn, from participant 0 upwards and round
again, one entry in every slot that carries no trigger and no throttle
command or read (a free slot). A trigger while the throttle is disabled is
not a free slot. A pass is as many visits as the table has
entries (4,096 full, 256 reduced). At a visit, with the visiting slot's
stream time:

* an entry that has ended is set to level 0, keeping its times and classes,
  and a release command is sent;
* an entry whose deferred bit is set, once a FIFO entry is free, has its
  present level sent as a resend and its bit cleared;
* during the refresh pass, an entry above level 0 has its level sent as a
  resend;
* an entry that a release-all has cleared is rewritten as cleared, with no
  command.

Because the sweep's position depends on which slots are free, the order of
commands between participants, and which participant's change is deferred
when the FIFO is nearly full, are free. These are exact: each participant's
own sequence of levels and kinds, sequence numbers without a gap, the
relation of ``THR_DEFERRED`` to the commands sent (below), and every entry as
read through the table command. A participant's release comes within one pass
after the first free slot whose stream time reaches its ``T_end``, or is
missing when a trigger of the participant after the end comes first. In that
case the rows for level 0 apply and no release is sent before the raise.

Software commands
~~~~~~~~~~~~~~~~~

Software reaches the controller through table commands, so its commands are
ordered with events. ``TBL_STATUS`` bit 0 stays set until the command has
passed the controller's table update. A release-all or caps command that then
waits at the head of the line does not keep bit 0 set.

=========  =====================  ==============================================================
Operation  Name                   Index and data
=========  =====================  ==============================================================
5          throttle set           index participant, data 1:0 level, 63:32 duration in us,
                                  95:64 guard in us
6          throttle release-all   none
7          throttle refresh       none
=========  =====================  ==============================================================

A set with level ``L`` above 0 at stream time ``t`` makes the entry level ``L``
with ``T_end = t + duration``, ``T_hold = t + guard`` and classes 0, whatever
``Lmax`` and the throttle enable, and sends a set command with level ``L``. A set
with level 0 releases the participant at once: level 0, ``T_end = t``,
``T_hold = t + guard`` and classes 0, and a set command with level 0. The guard
keeps the participant's next trigger from undoing the command while its
windowed counts decay. A set of a participant out of range changes nothing
and sends nothing.

A release-all makes every entry read as cleared (level 0, both times 0,
classes 0, deferred bit clear) from its slot on, and sends a release-all
command. The sweep then rewrites the old entries. A second release-all is
held, with ``TBL_STATUS`` bit 0 set, until the first has entered the FIFO and
the sweep has made one whole pass after the first, so that a cleared entry
cannot come back.

A refresh, for a gateway that has restarted and lost its levels, sends a caps
command and starts a refresh pass at its slot. During the pass, which is the
next as many visits as the table has entries, every entry above level 0 is
sent as a resend. A refresh during a refresh pass starts the pass again.
A set of a participant out of range is not counted under ``THR_SOFTWARE``.

Flow control
~~~~~~~~~~~~

A level change is a raise, a release or a set. A level change that finds no
room in the FIFO, counting the commands already on their way into it,
changes the entry all the same, sets the entry's deferred bit, is counted
under ``THR_DEFERRED`` and sets the ``THR_DEFERRED`` interrupt. The sweep sends
the present level of a deferred entry once the FIFO has room, and any later
command of the participant clears the bit. A resend of the refresh pass that
finds no room sets the deferred bit without a count. ``THR_DEFERRED``
therefore equals the level changes applied less the raise, release and set
commands sent.

A release-all or caps command that finds no room waits at the head of the
line, and every level change behind it is deferred, so it is never
overtaken. When both wait, the release-all goes first. A caps command that
finds another caps command waiting adds none, because the waiting one
carries the caps in force when it enters the FIFO. Commands leave in the
order of the controller's updates, so the gateway may miss intermediate
levels while it holds ``thr_tready_i`` low, but once it takes commands again
the last command of each participant carries its present level within one
sweep pass. Events are never stalled.

The throttle latency is measured from the last byte of the triggering
message at the MAC port to the first beat of its command, and is at most 120
core cycles while the gateway takes every beat.

Table read
~~~~~~~~~~

A table read of table 12 (throttle), index participant, returns the entry as
it reads at the command slot's stream time:

=========  ===========================================================
Bits       Field
=========  ===========================================================
1:0        level, 0 for an entry that has ended
2          deferred bit
15:8       classes
127:64     ``T_end``
191:128    ``T_hold``
=========  ===========================================================

An ended entry returns its stored times and classes. The deferred bit depends
on the FIFO and is not exact.

Core reset
~~~~~~~~~~

A core reset clears the FIFO and the sequence number, and the initialization
sweep clears the table. ``thr_tvalid_o`` is low through the reset and the
sweep, and a beat that the reset meets is withdrawn. The first two commands
after the sweep are a release-all with sequence number 0, because the
gateway may still hold levels that the block no longer knows, and the caps
with sequence number 1. That caps command carries the active caps when it is
queued, so a configuration load before it adds no caps command of its own.
This release-all does not hold a later software release-all.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. An access to an
unmapped address, a write to a read-only register, and a write with a strobe
low complete with ``pslverr`` set and change nothing. Reads have no side
effect.

Apart from a core reset, every transfer completes without wait states. The
block takes ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` in the setup phase.
``pslverr`` is high in the access phase of a failing transfer and low at every
other time. A write takes effect at the end of its access phase, so the next
transfer sees it even when its setup phase follows at once. That holds for the
written value, for the busy bits of a commit or table command that the write
started, for cleared interrupt status bits and for cleared counters.

``pready`` is low while ``rst_ni`` is low and for three cycles after it rises,
because the core leaves reset through a synchronizer. Cycle 1 after the rise
ends at the first rising edge of ``clk_i`` that samples ``rst_ni`` high. A
transfer whose access phase is held across a core reset completes in cycle 4.
A transfer whose setup phase is cycle 1 has two wait states and also
completes in cycle 4, one set up in cycle 2 has one wait state, and one set
up later has none.

==========  ===================  ====  ==========================================================
Address     Name                 Type  Description
==========  ===================  ====  ==========================================================
0x000       ``ID``               RO    0x56515344
0x004       ``VERSION``          RO    0x00010300
0x008       ``CTRL``             RW    0 port 0 enable, 1 port 1 enable, 2 pane statistics
                                       enable, 3 heavy-hitter statistics enable, 4 merge pause
0x00C       ``STATUS``           RO    0 initialization done, 1 commit pending, 2 command busy
0x010       ``COMMIT``           WO    writing 1 to bit 0 commits the shadow configuration, an
                                       error while a commit is pending
0x014       ``IRQ_STATUS``       W1C   interrupt status, bits as below
0x018       ``IRQ_ENABLE``       RW    interrupt enables
0x01C       ``COUNTER_CLEAR``    WO    writing 1 to bit 0 clears every counter
0x040       ``P0_MAC_HI``        RW    15:0 MAC address bits 47:32, 16 MAC filter enable
0x044       ``P0_MAC_LO``        RW    MAC address bits 31:0
0x048       ``P0_IP``            RW    destination IPv4 address
0x04C       ``P0_UDP``           RW    15:0 destination UDP port
0x050-05C   ``P1_*``             RW    port 1, as port 0
0x100       ``PANE_NS``          RW    pane width in ns
0x104       ``SKEW_NS``          RW    timestamp skew allowance in ns
0x108       ``FLEETING_NS``      RW    fleeting-order lifetime in ns
0x10C       ``AWAY_TICKS``       RW    away-from-touch distance in ticks
0x110       ``CROSS_GRACE_NS``   RW    crossed-book grace in ns
0x114       ``CLASS_ENABLE``     RW    7:0 enables of rate, cancel, order, fleeting, pair,
                                       spoof, layer, momentum
0x118       ``KEY_MODE``         RW    0 participant-symbol, 1 participant-session
0x120-12C   ``SEED0-3``          RW    sketch row seeds
0x130       ``RATE_ON``          RW
0x134       ``RATE_OFF``         RW
0x138       ``CANCEL_NUM``       RW    15:0 on numerator, 31:16 off numerator
0x13C       ``CANCEL_DEN``       RW    15:0 denominator
0x140       ``CANCEL_MIN``       RW
0x144       ``ORDER_NUM``        RW    15:0 on numerator, 31:16 off numerator
0x148       ``ORDER_DEN``        RW    15:0 denominator
0x14C       ``ORDER_MIN``        RW
0x150       ``FLEET_ON``         RW
0x154       ``FLEET_OFF``        RW
0x158       ``PAIR_ON``          RW
0x15C       ``PAIR_OFF``         RW
0x160       ``TOKEN_NS``         RW    rate-limit token period in ns
0x164       ``TOKEN_DEPTH``      RW    7:0 rate-limit bucket depth
0x168       ``SPOOF_MIN``        RW    smallest pulled quantity of a spoof
0x16C       ``SPOOF_NUM``        RW    15:0 spoof numerator
0x170       ``SPOOF_DEN``        RW    15:0 spoof denominator
0x174       ``LAYER_LEVELS``     RW    5:0 fewest marked levels of a layer
0x178       ``LAYER_MIN``        RW    smallest pulled quantity of a layer
0x17C       ``LAYER_TICKS``      RW    4:0 layer distance in ticks
0x180       ``PATTERN_NS``       RW    29:0 pattern window in ns
0x184       ``IGN_NS``           RW    29:0 ignition window in ns
0x188       ``IGN_TICKS``        RW    15:0 ignition distance in ticks
0x18C       ``IGN_DRIVES``       RW    15:0 fewest drives of an ignition
0x190       ``IGN_MIN``          RW    smallest exit quantity of an ignition
0x194       ``THR_CTRL``         RW    0 throttle enable, 5:4 maximum level
0x198       ``THR_CLASS``        RW    7:0 classes that can trigger, bits as ``CLASS_ENABLE``
0x19C       ``THR_DURATION``     RW    throttle duration in us
0x1A0       ``THR_HOLD``         RW    hold-off in us
0x1A4       ``THR_CAP1``         RW    13:0 cap of level 1
0x1A8       ``THR_CAP2``         RW    13:0 cap of level 2
0x1AC       ``THR_CAP3``         RW    13:0 cap of level 3
0x200-2AC   ``ACTIVE_*``         RO    active configuration, at the shadow address plus 0x100
0x300       ``TBL_CTRL``         RW    2:0 operation, 7:4 table, a write starts the command,
                                       an error while a command is busy
0x304       ``TBL_INDEX``        RW    command index
0x310-31C   ``TBL_WDATA0-3``     RW    command data, bits 31:0 at 0x310
0x320       ``TBL_STATUS``       RO    0 busy, 1 done since the last start
0x340-35C   ``TBL_RDATA0-7``     RO    read response, bits 31:0 at 0x340
0x400-440   message counters     RO    see Counters
0x480-4C4   event counters       RO    see Counters
0x500-53C   port 0 counters      RO    see Counters
0x540-57C   port 1 counters      RO    see Counters
==========  ===================  ====  ==========================================================

Bits outside a register's fields read as zero, and write-only registers read
as zero. Reset values are zero except ``ID``, ``VERSION``, ``PANE_NS`` (6,250,000),
``SKEW_NS`` (1,000,000), ``TOKEN_NS`` (1,000), ``TOKEN_DEPTH`` (4),
``CANCEL_DEN``, ``ORDER_DEN`` and ``SPOOF_DEN`` (1), ``SEED0`` to ``SEED3`` (0x2545F491,
0x9E3779B9, 0x7FEB352D, 0x846CA68B), ``LAYER_LEVELS`` (63), ``PATTERN_NS``
and ``IGN_NS`` (1,000,000), ``IGN_TICKS`` and ``IGN_DRIVES`` (0xFFFF), ``THR_CTRL`` (0x30),
``THR_DURATION`` (60,000,000), ``THR_HOLD`` (1,000,000), ``THR_CAP1`` to
``THR_CAP3`` (1,000, 200 and 50) and every ``*_ON``, ``*_OFF`` and ``*_MIN`` register (0xFFFFFFFF,
with the numerators 0xFFFF).

Configuration
~~~~~~~~~~~~~

The registers from 0x100 to 0x1AC are shadows. A commit copies all of them at
once into a pending set. The sequencer marks the next slot that advances the
pane number as an epoch, and each unit loads its active copy from the pending
set as that slot reaches it, so that slot and every later one see only the
new values and earlier slots only the old. The sequencer is the exception
for the epoch slot itself, whose pane advance and skew check are made with
the old values because they decide that it is the epoch. The commit is then
applied and ``STATUS`` bit 1 clears. Until the first message passes checks 1
to 10 after a core reset, a commit is applied at once. A change of
``PANE_NS`` restarts every window at the epoch: the epoch slot's pane number
is the one before it plus 16, in place of its own advance, and the pane is
rephased at the epoch slot's timestamp (``E = t + P`` with the new width). A change of a seed or of
``KEY_MODE`` restarts the sketch alone.

The port registers (0x040 to 0x05C) may be written only while the port's
enable bit is clear. A write while it is set is an error.

Interrupts
~~~~~~~~~~

===  ===================  ===================================================
Bit  Name                 Set when
===  ===================  ===================================================
0    ``SUSPECT``          a symbol becomes suspect
1    ``GAP``              a session counts a gap, gap-open or not
2    ``RECORD_DROPPED``   an alert or statistics record is dropped
3    ``STASH_FULL``       every order-table stash entry holds a live order
4    ``FIFO_OVERFLOW``    a port drops a message on a full message FIFO
5    ``INIT_DONE``        the core finishes its initialization sweep
6    ``CMD_DONE``         a table command completes
7    ``THR_DEFERRED``     a throttle level change is deferred
===  ===================  ===================================================

Counters
~~~~~~~~

Counters are 32 bits and wrap. ``COUNTER_CLEAR`` and a core reset clear them.

=========  =================================================
Address    Counter
=========  =================================================
0x400      ``ACCEPTED``
0x404 +    one per reject cause, at 0x400 + 4 x code, with these codes, which are
           not the order of the checks:
           1 ``CRC``, 2 ``UNKNOWN_TYPE``, 3 ``SESSION_RANGE``, 4 ``SYMBOL_RANGE``,
           5 ``PARTICIPANT_RANGE``, 6 ``PRICE_RANGE``, 7 ``QTY_RANGE``, 8 ``TIME_SKEW``,
           9 ``DUPLICATE``, 10 ``REPLAY``, 11 ``DUP_ORDER``, 12 ``UNKNOWN_ORDER``,
           13 ``FIELD_MISMATCH``, 14 ``STALE_ORDER``, 15 ``TABLE_FULL``, 16 ``OVER_RESTING``
0x480      ``GAPS``
0x484      ``ALERTS``
0x488      ``SUPPRESSED_SYMBOL``
0x48C      ``SUPPRESSED_RATE``
0x490      ``ALERT_DROPPED``
0x494      ``STATS_DROPPED``
0x498      ``OVERFLOW_FULL``
0x49C      ``AGG_OVERFLOW``
0x4A0      ``CROSSED``
0x4A4      ``SUSPECT_SYMBOLS``, symbols that became suspect
0x4A8      ``RELOCATIONS``, stash entries moved into free way entries
0x4AC      ``PATTERN_EVICTIONS``, spoofing pair table ways taken from a pair with an
           open episode
0x4B0      ``MOMENTUM_EVICTIONS``, momentum pair table ways taken from a pair with an
           open episode
0x4B4      ``THR_RAISES``, throttle raises applied, sent or deferred
0x4B8      ``THR_RELEASES``, throttle releases at the end applied by the sweep, sent or
           deferred
0x4BC      ``THR_SOFTWARE``, throttle set, release-all and refresh commands applied
0x4C0      ``THR_DEFERRED``, throttle level changes deferred
0x4C4      ``THR_TAKEN``, throttle commands taken by the gateway
0x500 +    port 0, at 0x500 + 4 x index: 0 ``MESSAGES`` (read by the core), 1 ``FRAMES``,
           2 ``NOT_IP_UDP``, 3 ``FILTERED``, 4 ``FRAGMENT``, 5 ``OVERSIZE``,
           6 ``IP_CHECKSUM``, 7 ``RUNT``, 8 ``NOT_READY``, 9 ``DISABLED``,
           10 ``UDP_CHECKSUM``, 11 ``FRAME_ERROR``, 12 ``LENGTH``, 13 ``PARTIAL``,
           14 ``FIFO_FULL``, 15 ``PORT_RESET`` (messages flushed by a port reset)
0x540 +    port 1, the same
=========  =================================================

The port counters are kept in the core clock domain. Frame counts reach it
through the message FIFO, behind the messages of the frame, so they may lag
the frame by the FIFO's contents.

Table commands
~~~~~~~~~~~~~~

A write to ``TBL_CTRL`` starts a command with ``TBL_INDEX`` and
``TBL_WDATA0-3``. The command enters the pipeline in the next empty slot
after the merge and so is ordered with messages. A command started during
the initialization sweep waits until the sweep has ended. ``TBL_STATUS`` bit 0 stays set
until it has passed every unit, and the response is then in ``TBL_RDATA``.

=========  =====================  ==========================================================
Operation  Name                   Index and data
=========  =====================  ==========================================================
1          session resync         index session, data 31:0 start number and 32 start
                                  flag, other data bits ignored
2          symbol resync          index symbol
3          table read             index and data by table, below
4          table write            limits table only: index symbol, data 31:0 minimum
                                  price, 63:32 maximum price, 95:64 maximum quantity
5-7        throttle commands      see Throttle output
=========  =====================  ==========================================================

=====  ===============  ===============================  ================================================
Table  Name             Index, data                      Response
=====  ===============  ===============================  ================================================
0      limits           symbol                           31:0 minimum price, 63:32 maximum price,
                                                         95:64 maximum quantity
1      session          session                          1:0 state (0 unsynchronized, 1 in sequence,
                                                         2 gap-open), 63:32 expected sequence
2      symbol           symbol                           0 quarantined, 1 suspect, 7:4 generation,
                                                         8 bid valid, 9 ask valid, 63:32 best bid,
                                                         95:64 best ask, 96 crossed
3      order            data 31:0 order ID, 39:32        0 found, 15:4 participant, 31:16 symbol,
                        session                          32 side, 95:64 price, 127:96 quantity,
                                                         159:128 add time
4      level            symbol; data 0 side, 63:32       31:0 aggregate quantity
                        price
5      participant      participant                      six lanes, 32 bits each, lane 0 in 31:0
6      sketch           data 1:0 row, 31:16 column       31:0 running total, 63:32 the low 20
                                                         bits of the command slot's pane number
7      heavy hitter     slot                             0 occupied, 63:32 key, 95:64 exact count,
                                                         127:96 rank
8      alert state      participant; data 15:0 symbol    3:0 state bits of rate, cancel, order and
                        or session of the pair key       fleeting, 4 pair state bit of the key,
                                                         127:64 rate-limit time
9      overflow         symbol; data 0 side, 36:32       31:0 aggregate, 63:32 price, 64 valid,
                        entry                            127:96 window anchor
10     pattern          set; data 1:0 way, 8 trade side  0 open, 1 spoof fired, 2 layer fired,
                                                         7:4 generation, 31:16 participant,
                                                         47:32 symbol, 95:64 traded ``X``,
                                                         127:96 pulled ``Q``, 143:128 pulled orders
                                                         ``N``, 191:160 level map ``M``,
                                                         223:192 ``C - S``, 255:224 ``D - C``
11     momentum         set; data 1:0 way, 8 direction   0 open, 1 fired, 2 ``Rv``, 7:4 generation,
                        ``u``                            31:16 participant, 47:32 symbol, 63:48 drive
                                                         count ``V``, 95:64 ``R``, 127:96 ``Rx`` (zero
                                                         while ``Rv`` is clear), 159:128 ``K``,
                                                         191:160 ``E``, 223:192 ``C - S``,
                                                         255:224 ``D - C``
12     throttle         participant                      see Throttle output
=====  ===============  ===============================  ================================================

A window counter that is read returns its value brought up to the pane number
of the command slot. A pattern or momentum read returns the episode as it
stands at the command slot's tracker clock, and zero when the episode is
closed. A best price is meaningful only while its valid bit is
set. Every command leaves its response in ``TBL_RDATA``, which is zero for a
resynchronization, a table write, an operation or table not listed and a read
of an index out of range. Operations and tables not listed, and commands with
an index out of range, change nothing.

Limits table reset values are minimum price 0, maximum price 0xFFFFFFFF and
maximum quantity 0xFFFFFFFF.

Resets
------

Each clock domain has its own reset, and a reset of one domain alone has
these effects.

A port reset loses the frame in progress and holds ``tready`` low. The
messages that the port had placed in its FIFO and the core had not yet read
are discarded and counted under ``PORT_RESET``. The port's message index
restarts at zero. The port raises ``tready`` again once the core has
acknowledged the flush, and a frame that starts in the first cycle after that
is received whole. Sessions on the port see a gap later. No other state
changes.

A port that is not used may have its clock stopped while its reset is held
low. It keeps ``tready`` low and the rest of the block is unaffected.

A core reset clears every core state. After it the core sweeps its RAMs,
which takes at most 40,000 core cycles at full size. During the reset and the
sweep, ports drop whole frames and ``dma_tvalid_o`` and ``thr_tvalid_o`` are
low. A frame that starts then is counted by the order of Frame acceptance:
under ``DISABLED`` while the port's enable bit is clear, which the core reset
clears, and otherwise under ``NOT_READY``.
Events still in the core when the reset is asserted are lost with their
records, and so is every record that the DMA stream has not sent whole. A
record that the reset meets part-sent ends after the beats already taken,
without ``tlast``, and after the sweep the stream starts with beat 0 of a new
record.
APB holds ``pready`` low during the reset and shortly after it, as Registers
gives. During the sweep, registers can be accessed and ``STATUS`` bit 0 reads
zero. Port counters kept in the core are cleared, and the ports keep their
message index. A frame in progress when the core reset is asserted is counted
once: under ``DISABLED`` when the port's enable bit was clear at its start, and
otherwise under ``NOT_READY``. A frame is in progress when it started before
the assertion, as Frame acceptance gives for a change of the core's state, and
its last beat is taken after ``rst_ni`` falls. Its messages not yet cut, whose
last byte is taken after the fall, are dropped and take no message index,
while those already cut keep theirs.

When a port reset is asserted while the core reset is, or within two MAC
clock cycles after ``rst_ni`` rises, the port's frame in progress and the
counts that the port has not yet passed to the core are lost.

Requests that meet
------------------

=======================================================  ===========================================
Requests                                                 Outcome
=======================================================  ===========================================
two events on one order key in consecutive slots         the second sees the first's result
two events on one book level, side or overflow row       the second sees the first's result
in consecutive slots
two events on one participant or sketch counter word     the second sees the first's result
in consecutive slots
an event and the expiry of its counter's pane in one     the expiry is applied first, then the event
slot
an event and a relocation, re-centering or scrubbing     the event's result is as if the background
step on the same state                                   step had run in the slot before it
an APB write of a shadow register and an epoch           the epoch loads the last committed set, and
                                                         a write after the commit waits for the next
                                                         commit
an APB command and messages                              the command sits in the pipeline between the
                                                         messages that the merge put before and after
                                                         it, in an order that is free
both ports holding a message in one cycle                round-robin, in an order that is free and
                                                         visible on the merge output
an APB read of a counter and its increment               the read returns the value before or after,
                                                         free
a trade and a pull of one pair, or events of two pairs   the second sees the first's result,
of one pattern set, in consecutive slots                 allocation and eviction included
drives and exits of one pair in consecutive slots        the second sees the first's result
drives of two pairs of one momentum set in consecutive   the second sees the first's allocation and
slots                                                    eviction
an execute that is a spoofing trade and a momentum       both tables are updated in the same slot,
exit, or a replace that is a pull and a drive            each as if the other did not exist
a pattern or momentum table read and an event on its     the read returns the state after the event
set in the slot before
an event and the scrubber on one set of either table     the scrubber changes no outcome
two triggers, or a trigger and a throttle command, of    the second sees the first's result
one participant in consecutive slots
a trigger after a participant's end, before the sweep    the rows for level 0 apply, and no release
reaches the entry                                        is sent before the raise
a trigger and the sweep                                  the sweep visits only free slots, and a
                                                         release at the end is sent only for an entry
                                                         still above level 0 at its visit
a throttle table read and a trigger of its participant   the read returns the entry after the trigger
in the slot before
a release-all or caps command with a full FIFO           it waits at the head of the line, and level
                                                         changes behind it are deferred
a configuration load that changes a cap, at a slot       the caps command is queued first, and the
that triggers                                            trigger is decided with the new settings
commands of different participants                       the order between them is free
commands of one participant                              in the order of its updates, exact
=======================================================  ===========================================
