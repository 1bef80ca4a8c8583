Book builder
============

The book builder (``vq_book``) keeps the aggregate quantity of every price
level of every symbol and side, and after each book operation it reports the
best bid and offer before and after the operation. Each side of a symbol holds
its levels in two places. A window of 256 consecutive ticks starting at the
side's anchor holds one aggregate per tick in the level RAM, with a 256-bit
occupancy row that marks the ticks with a non-zero aggregate. An overflow row
holds up to 32 levels outside the window, kept sorted best first (highest
price first for bids, lowest first for asks). A symbol header holds the best
bid and ask and the crossing state. The window follows the best price through
re-centering steps that run in slots the book does not otherwise use.

The unit follows the core-unit convention. It passes one slot a cycle with a
fixed latency of 6 cycles and never stalls.

Storage
-------

=================  ==================================  ===============  ===============
Array              Organization                        Full             Reduced
=================  ==================================  ===============  ===============
level RAM          symbol, side, tick x 32             524,288 x 32     32,768 x 32
occupancy RAM      one bank a side, symbol x 256       2 x 1,024 x 256  2 x 64 x 256
overflow RAM       one bank a side, symbol x 2,112     2 x 1,024 x      2 x 64 x 2,112
                                                       2,112
header RAM         symbol x 131                        1,024 x 131      64 x 131
suspect flags      registers                           1,024            64
=================  ==================================  ===============  ===============

Every RAM sits behind ``vq_ram_1r1w`` with a read latency of 2. The level RAM
is addressed by symbol, side and the low 8 bits of the price, so a price and
the price 256 ticks away share a word. An overflow word holds the side's
32-bit anchor and 32 levels of valid bit, price and aggregate. A level in the
overflow row always has a non-zero aggregate and lies outside the window, and
the valid levels are packed at the start of the row. Sides are in separate
banks so that a resynchronization clears both sides of a symbol in one cycle.
A header word holds the valid flag and price of the best bid and of the best
ask, the crossing flag and the stream time at which the symbol crossed.

A level RAM word counts only while its occupancy bit is set. The level RAM is
never cleared, and a word left by an earlier level is ignored until an
operation writes the tick again.

Pipeline
--------

=====  ============================================================================
Cycle  Work
=====  ============================================================================
0      decode the slot, or take a re-centering step or sweep step into an idle
       slot; read the level word, both banks of the occupancy and overflow rows,
       and the header
1      decode the tick, derive the compare prices, select the forwarding sources
       and copy the older forwarded result
2      execute: test the operation against the word of each RAM bank, the
       latest result and the older forwarded one, take the side state and its
       tests from one of them, apply the operation to the window level or the
       overflow row
3      write the level, occupancy and overflow RAMs; scan the window in groups of
       16 ticks, classify the far levels against the anchor
4      lowest and highest occupied ticks, best price of the touched side; stream
       time since the crossing
5      best bid and offer before and after, crossing test, suspect flags; target
       anchor and every bound of a step, with all wide adds
6      ``slot_o``, table response and pulses; header RAM and suspect flag
       writes; the bounds compared in parallel and the direction chosen
7      re-centering plan to the engine
=====  ============================================================================

The side state is a read-modify-write loop that closes in one cycle in the
execute stage. The next operation on the same side takes the result of the
previous one directly, from a copy of the result register that only the
execute stage reads. The two results before that are held in
registers until the RAM write has landed, and the one that applies is known
at cycle 1, so it is copied there into a single forwarding register. The
execute stage then chooses only among the latest result, that register and
the RAM word. Level words forward by symbol, side and tick in the same way. Header fields are merged from the write stage and
two further registers, and the header of the operation one slot ahead is
taken at cycle 5, where it is final. The second operation of every pair in
the table below therefore sees the first one's result.

=================================================  ==========================================
Requests                                           Outcome
=================================================  ==========================================
two operations on one level in consecutive slots   the second applies to the first's result
two operations on one side in consecutive slots    the second sees the first's window,
                                                   occupancy, overflow row and anchor
two operations on one symbol in consecutive slots  the second's best prices before are the
                                                   first's after
an event and a re-centering step on one side       the event applies to the state the step
                                                   left, as if the step had run in an
                                                   earlier slot
a resynchronization and an operation on the        the operation sees the empty book
symbol in the next slot
=================================================  ==========================================

Synthesis builds a plain sum or difference as a ripple chain of full adders,
about 57 ps a bit at the slow corner, so every sum of 32 or 64 bits in the
unit is written as 8-bit pieces, each formed for both carries in and chosen by
the piece below, and the magnitude compares of the execute stage are built
from 8-bit pieces too. The far sums of the execute stage are the exception.
Synthesis rebuilt their pieces as one ripple chain with the carry of the
lower pieces fed into the top piece, so they use the library's prefix adder.

The execute stage makes its compares (far prices against the operation's
prices, far aggregates against its quantity, window membership and the
occupancy of the tick) on four candidate states at once: the latest result,
the older state and the word of each of the two RAM banks. The forwarding
select and the side then pick one set of results, so neither select lies in
front of a compare. The far sums with the operation's quantity are formed
side by side on the same four states, so that both selects also come after
the sum. They are held on kept nets, because synthesis otherwise shares one
adder among them and puts the select back in front of it. The quantity is
inverted for a subtract at cycle 1, so that the sums need no choice between
add and subtract. A far aggregate is compared once, with a bound registered
at cycle 1 that is the quantity for a subtract and its complement for an
add, because an add reads only the overflow and a subtract only the drain.
Whether a far level lies ahead of the operation's price comes from a
greater-than and an equality compare of the two prices, and the side picks
the direction after them. The loop through the latest result therefore holds
one set of compares or sums and the edit of the row, but no select in front
of them.

The select and the operation's quantity and compare prices are registered at
cycle 1 once for every far level, and the select once more for every 64 ticks
of occupancy and for the anchor. The tests of each far level and the window
tests have select copies of their own, apart from those that steer the row
into the edit. The result register at cycle 3 has a copy for the execute
loop, because the register itself drives the write data of the RAMs (32 or
more macro pins a bit at full size), the forwarding at cycle 1 and the
search. No flop of the execute stage then drives more than about a hundred
inputs. The copies are kept, because synthesis merges equal registers. With a
single select flop the layout placed a tree of about ten buffers between it
and the row, and the execute loop missed the period.

The header merge in front of the time since the crossing is chosen a
cycle early, and its select is registered once for every 16 bits of the
time. The suspect flag is written a cycle after its test and
forwarded to the next operation on the symbol. It is read a stage early, at
cycle 4, with the write of that cycle forwarded, so the test at cycle 5 holds
no select over all symbols. The write is registered as a one-hot group of 32
flags, a one-hot flag within the group and a copy of the value for each
group, so no register drives every flag. The search compares every far level
and every tick with the anchor, so it reads the anchor from a copy of the
result register of its own. The re-centering search
compares all bounds of a step in parallel in one stage and picks the step in
the next. The engine looks only at registered tags of the slots in flight,
so a slot that enters the book is seen by the engine one cycle later, before
a step can follow it. The tags older than the youngest are compared with the
side of the next plan a cycle ahead, so a plan meets a single tag compare
when it arrives.

Synthesis of the unit alone at full size (``make synth-vq_book``) gives
383,584 cells, 32,545 registers and 1,272,035 um2 with 5,328 macros. The
period is met before layout at the slow corner with no failing endpoint. The
slot output meets its budget into 120 fF with 27.1 ps, no input comes closer,
and the least slack between registers is 44.3 ps. The timing report gives
each endpoint its worst path, and the 2,000 endpoints between registers with
the least slack, down to 178.2 ps, are reached from these registers:

=================================================================  ==========
Path                                                               Slack (ps)
=================================================================  ==========
time since the crossing, from the held select at stage 4           44.3
time since the crossing, from the header operation at stage 4      63.5
execute loop, from the operation's copies through a far sum to     83.3
the result register
re-centering engine, from the plan into the scanned group          124.6
=================================================================  ==========

The whole design is timed from the unit netlists with the wire estimate of
the whole die (``make synth-top``), which loads a net that spreads over the
unit far more heavily than the unit's own estimate does. A net of a few
hundred inputs that the unit alone leaves with over 100 ps to spare can miss
the period there, which is why the flag arrays are written from one-hot
groups and the search has its own anchor. Timed that way, the book's worst
path is the same as alone, 44.3 ps.

The synthesis tool's own estimate after layout misses by 35 ps, on the paths
from the output registers into ``slot_o`` and ``init_done_o``. On the RTL
before the tests were made per RAM bank and the loop had its own copy of the
result, the same target missed by 98.8 ps between registers, on the path
from the bank select of one far aggregate through its drain compare and the
removal of the level into the result register. Its estimate missed by 37 ps on the
same output.

Layout of the unit alone at reduced size (``make pnr PNR_TOP=vq_book``) passes
sign-off at both corners, and its routed netlist is proved equal to the RTL.
These figures are of the RTL before the tests were made per RAM bank, and
the layout has not been run again since.

=============================  ========  ========
Result                         WC        BC
=============================  ========  ========
setup slack (ps)               110.5     572.2
hold slack (ps)                32.9      14.5
=============================  ========  ========

Every net is routed, with no wiring fault, no design rule violation and
10,491 hold buffers. The worst setup path at WC runs from ``slot_i`` to the
level RAM's address, and no register-to-register path comes closer.

Operations
----------

An add whose price lies in the window adds its quantity to the tick's
aggregate and sets the occupancy bit. A subtract takes its quantity off and
clears the bit when the aggregate reaches zero. A subtract larger than the
aggregate leaves zero, which can happen only on a suspect symbol. An add
whose result would exceed 2^32 - 1 is not applied, marks the symbol suspect
and pulses ``agg_overflow_o``.

An operation outside the window looks its price up in the overflow row. A
match is updated, and removed when a subtract empties it. An add with no match
inserts a new level in sorted order. When the row already holds 32 levels the
new level is not placed, the symbol becomes suspect and ``overflow_full_o``
pulses. This happens exactly when an add creates a level whose price is
outside the window while the side already holds 32 levels outside the window.
It cannot happen to an add at a price that already holds a level, to a price
inside the window, or on a side that holds no more than 31 levels before the
add. A side that never holds more than 32 levels at once therefore never loses
a level, wherever its window is.

After every operation the best price of the touched side is found from the
new state. The window's highest and lowest occupied ticks come from a two-stage
priority search over the occupancy row, split at the anchor tick so that ticks
below it count as the page above. The first overflow level is the best far
level. It is the best price when it lies on the aggressive side of the window
(above it for bids, below it for asks) or when the window is empty.

Window placement
----------------

The window of a side covers the prices from the anchor to the anchor plus
255. The anchor lies between 0 and 2^32 - 256, so the window never wraps. The
target anchor of a side with a best price is

* for bids, the best price minus 191,
* for asks, the best price minus 64,

limited to that range. A settled window therefore holds the touch with 64
ticks of guard band on its aggressive side and 191 ticks behind it. A side
without a best price keeps its anchor.

An operation whose result leaves the anchor more than 32 ticks from the
target starts re-centering. Once started, the side is stepped until the anchor
equals the target. Each step moves the anchor toward the target by as many
ticks as it can while moving at most one level out of the window and one far
level into it. Both sit in the same level word, because the tick that leaves
and the tick that enters are 256 apart. A step therefore stops at the first
occupied tick behind it and at the nearest far level ahead of it, and it can
cross any run of empty ticks, including jumps of more than 256 ticks when the
window is empty.

A step that would move a level into a full overflow row without bringing one
in is shortened to end one tick before that level, so that it moves no level,
and the move ends there. When the level already sits at the anchor, no step
runs. A step cut to one tick (see below) that finds no room is dropped in the
execute stage, which leaves the anchor at the same place. The settled anchor
therefore depends only on the levels and the target, not on when the steps
ran, and it can be worked out from the event stream alone. A move that
stopped short is taken up again by the next operation on the side that finds
the anchor more than 32 ticks from the target.

Steps are planned from the state after an operation, at cycle 7, and run in
the next slot that carries no book operation, resynchronization or level or
overflow read. An event or rejected message without a book operation leaves
the side path free, so a step can share its slot. When an operation on the
same side enters the pipeline between the plan and the step, the step moves
one tick only and checks the anchor and the room in the overflow row in the
execute stage. The engine works on one side at a time. A side that asks for
re-centering while the engine is busy with another side is remembered in a
flag, and the flags are scanned 32 at a time, one group a cycle, when the
engine is free. The group under the scan is kept in a register of its own,
formed a cycle ahead for the group kept and for the next group, so the engine
decides from that register and not through a select of all 2,048 flags. A
flag is set or cleared a cycle after the engine decides on it, from
registers that hold the edit as a one-hot group and one-hot flags within the
group. The next group and the test for waiting sides take that pending edit
into account, so the engine sees each edit in the same cycle as before, and
the decision itself drives a few registers and not every flag. A
free engine loads the plan's step fields on every cycle, and only the symbol,
side and probe bit wait on the scan. An operation on the side that the engine
holds sets no flag, because the engine's next plan already sees it. After 16
steps in a row on one side the engine leaves it for any waiting side and flags
it again. A step takes at least 8 cycles from plan to plan.

A move takes at most 65 steps: each step but the last ends where a level
leaves or enters the window, at most 32 levels enter, and no more than 32
levels can be outside the window at once. The directed test builds that case
on each side, 32 far levels entering and 32 window levels leaving in turn,
and the move completes 516 cycles after the last operation with every slot
free, against the bound of 520 cycles that the specification gives.

Suspect symbols and crossing
----------------------------

A symbol becomes suspect on a slot that carries a message rejected with
``DUP_ORDER``, ``FIELD_MISMATCH``, ``OVER_RESTING`` or ``TABLE_FULL`` for it, on a
level that is not placed, on an aggregate overflow, and on a crossing past the
grace. ``suspect_o`` pulses when a symbol that was not suspect becomes suspect.
A suspect symbol is still updated.

The crossing state is updated after every book operation except the first
operation of a replace, so a replace is judged by the book it leaves. When
the book is crossed (both sides valid and best bid at or above best ask) and
no crossing is recorded, the stream time is recorded. When it is crossed and a
crossing is recorded, the symbol becomes suspect if the stream time exceeds
the recorded one by more than ``cross_grace_ns``, and ``crossed_o`` pulses.
This test is made, and ``crossed_o`` pulses, for every such operation, so
``CROSSED`` counts operations rather than symbols. When the book is not
crossed, the record is cleared. The second operation of a replace uses the
stream time of its replace slot. Messages without a book operation do not
take part in the crossing test.

``cross_grace_ns`` is taken from the pending configuration by the slot that
carries the epoch flag and by every later slot, and at ``cfg_load_i``.

Resynchronization and initialization
------------------------------------

``CMD_SYMBOL_RESYNC`` with an index below the symbol count clears both sides
of the symbol (occupancy row, overflow row, anchor set to zero), the best
prices, the crossing record and the suspect flag, in the command's own slot.

After a core reset the unit sweeps one symbol a cycle, clearing both banks
of the occupancy and overflow RAMs and the header RAM, and raises
``init_done_o`` when the last symbol is written (1,024 cycles at full size).
Slots that reach the unit before ``init_done_o`` must be empty. The suspect
flags and all control state are reset directly.

Slot fields and table reads
---------------------------

The unit fills ``bbo_before``, ``bbo_after`` and ``suspect`` of every slot.

========================================  ==============================================
Slot                                      Fields
========================================  ==============================================
book operation                            best prices before and after the operation,
                                          suspect after it
event without an operation, symbol below  the symbol's current best prices in both, and
the symbol count, not a heartbeat         its suspect flag
any other slot                            zero
========================================  ==============================================

The unit answers table reads of three tables, with its response valid in the
cycle ``slot_o`` carries the command. An index outside the symbol range gives
a valid response of zero.

=====  =========  ====================================  ==================================
Table  Name       Index, data                           Response
=====  =========  ====================================  ==================================
2      symbol     symbol                                1 suspect, 8 bid valid, 9 ask
                                                        valid, 63:32 best bid, 95:64 best
                                                        ask, 96 crossing recorded
4      level      symbol; data 0 side, 63:32 price      31:0 aggregate, from the window or
                                                        the overflow row
9      overflow   symbol; data 0 side, 36:32 entry      31:0 aggregate, 63:32 price,
                                                        64 valid, 127:96 anchor
=====  =========  ====================================  ==================================

Ports
-----

====================  =====  ====================================================
Port                  Dir    Description
====================  =====  ====================================================
``clk_i``             in     core clock
``rst_ni``            in     core reset
``cfg_pending_i``     in     pending configuration, ``cross_grace_ns`` is used
``cfg_load_i``        in     load the active configuration now
``slot_i``            in     slot from the order table
``slot_o``            out    the slot 6 cycles later, book fields filled
``tbl_resp_o``        out    table response, book fields only
``init_done_o``       out    initialization sweep finished
``overflow_full_o``   out    pulse, a level was not placed
``agg_overflow_o``    out    pulse, an add was not applied
``crossed_o``         out    pulse, an operation found its symbol crossed past the
                             grace
``suspect_o``         out    pulse, a symbol became suspect
====================  =====  ====================================================

The pulses are aligned with the slot that caused them on ``slot_o``.

Every output comes from a register that drives that output and nothing
else, with no gate between the register and the port. The whole design is
timed from the unit netlists as written, and the book is synthesized against
the load of the units that read it, so only such a register can be sized for
that load without slowing the book's own paths. ``slot_o`` fans out to the
participant directory and the pattern tracker. The slot is therefore gated by
its live flag at stage 5, ahead of its output register, and the header merges
its symbol fields into the level and overflow read data ahead of the response
register. ``slot_o`` is assembled field by field from that register and the
header's best-price and suspect registers. ``init_done_o`` is a copy of the
sweep flag that nothing in the unit reads, kept apart from it in synthesis.

Verification
------------

The unit testbench (``dv/unit/book``, target ``test-book``) drives slots as
the order table would, keeps its own live orders, and holds a reference book
written from the specification and this chapter. Every output slot is
compared in full, with the best prices before and after, the suspect flag, the
pulses and the table responses. Level reads compare the aggregate with the
sum of the live orders' quantities, or with the reference book on a symbol
that lost a level. Every level an operation touches is read back later in the
stream, and every symbol and level is read at the end of a run.

The directed test covers replaces beyond the window on both sides, the touch
walking 600 ticks with events on both edges of the window and a 10,000-tick
jump, a full overflow row, a step that waits for room and a stale step that is
dropped for lack of it, a move that stops short of its target for lack of room
and goes on once an operation passes the hysteresis, a step that swaps a level
out and a far level in, a crossed book from a missing cancel with the grace
rule and an epoch change of the grace, back-to-back operations on one level,
one side and one overflow row, aggregate overflow, prices at both ends of the
range, reject causes, out-of-range commands, resynchronization next to
operations, and a core reset in the middle of traffic followed by an
operation in the first slot after initialization. Each cause of a suspect
symbol (the four reject causes, a level not placed, an aggregate overflow and
a crossing past the grace) is followed by a resynchronization, a symbol read
that shows the flag clear and an operation that reports the symbol healthy.
The longest move of a side, 65 steps, is built on each side and timed from the
last operation to the step that reaches the target, which the testbench sees
in the write stage without reading the side. The random test runs drifting and
jumping markets with far levels, crossing orders that are mostly cancelled
within the grace, bursts on one level, replaces, rejects, resynchronizations
and reads, with at most 32 levels a side so that no level can lack room. The
dense test allows 48 levels a side. Whether a new level finds room then
depends on the window position, which the reference does not model, so the
testbench lets the pipeline drain after each add that could be refused. It
accepts a refusal only for a new price on a side that already holds 32 levels,
and applies it to the reference before the next slot.

=============================  ============  ======  =============
Run                            Build         Slots   Result
=============================  ============  ======  =============
directed                       reduced       11,100  pass
random, seed 2                 reduced       40,331  pass
random, seed 3                 reduced       40,315  pass
dense, seed 4                  reduced       52,493  pass
random, seed 4, random start   reduced       27,366  pass
directed                       full          11,100  pass
random over all symbols        full          51,589  pass
=============================  ============  ======  =============

Longer runs outside the make target also passed: three random and three dense
seeds of 150,000 slots at reduced size and one random run of 100,000 slots
over all symbols at full size. On an earlier state of the unit, before the
timing changes and the stop short of a move, ten hand-made one-line faults in
forwarding, window membership, overflow editing, crossing time, the
best-price search and the re-centering engine were each caught by the
directed or the random test, and that check has not been repeated since. The
directed, random (seed 2) and dense (seed 4) tests also pass under Verilator
with assertions on, on the present RTL. Line and branch coverage and formal
proofs have not been run on this unit.
