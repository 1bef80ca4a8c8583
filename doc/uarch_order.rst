Order table
===========

The order table (``vq_order_table``) holds every live order under its key of
session and order ID. It checks each cancel, partial cancel, replace and
execute against the stored order and turns every accepted event into book
operations. Orders live in a 4-way cuckoo hash of buckets of 4 entries, with a
64-entry stash for adds that find all 16 candidate entries taken. A
relocation engine moves stash entries into the ways, and a scrubber removes
the orders of a resynchronized symbol. Both run as operations of the table's
own pipeline in slots that carry no table operation, so they never delay an
event.

The unit follows the core-unit convention. It passes one slot a cycle with a
fixed latency of 8 cycles and never stalls. Every operation reads and writes
table state at one point of the pipeline, in slot order, and forwarding makes
each operation see the result of every operation ahead of it.

Ports
-----

Besides the ports of the core-unit convention the unit has these:

==================  ===  ====================================================
Port                Dir  Description
==================  ===  ====================================================
``stash_full_o``    out  one-cycle pulse when every stash entry has become
                         valid and live
``relocation_o``    out  one-cycle pulse for every entry moved from the stash
                         into a free way entry, not for a displacement
``resync_ready_o``  out  high when the scrubber has finished a pass since the
                         last symbol resynchronization, and after the sweep
==================  ===  ====================================================

Every output comes from a register that drives that output and nothing
else. The whole design is timed from the unit netlists as written, and the
unit is synthesized against the load of the units that read it, so only
such a register can be sized for that load without slowing the unit's own
paths. The second operation of a replace reads the fields it needs (kind,
message type, cause, book operation, symbol, side, price and quantity) from a
copy of the outgoing slot register, and the unit's own logic reads a copy of
the ways' sweep flag. Synthesis keeps the copies apart. ``resync_ready_o`` is
registered from the scrubber's done flag and the end of the sweep, a cycle
behind them.

The parameters ``BUCKETS`` and ``STASH`` default to the configuration sizes.
Tests set them lower to make keys collide. The configuration does not affect
the table, so ``cfg_pending_i`` and ``cfg_load_i`` are unused.

Storage
-------

==================  ===================================  ===============  ===============
Array               Organization                         Full             Reduced
==================  ===================================  ===============  ===============
way RAM (4)         bucket x 4 entries                   8,192 x 648      256 x 616
stash               registers, entry, origin way, kicks  64 x 169         64 x 161
generation table    registers, symbol x 4 bits           1,024 x 4        64 x 4
stale symbol        registers, symbol and generation     1                1
==================  ===================================  ===============  ===============

Every way RAM sits behind ``vq_ram_1r1w`` with a read latency of 2. A RAM word
is one bucket and is always written whole.

=============  =====  ================================================
Entry field    Bits   Contents
=============  =====  ================================================
valid          1
generation     4      generation of the symbol when the order was added
session        6      key, upper part
order ID       32     key, lower part
symbol         10
participant    12
side           1
price          32     current price
quantity       32     remaining quantity
add time       32     bits 31:0 of the add's timestamp
=============  =====  ================================================

Symbol and participant are 6 and 8 bits in the reduced build, which makes an
entry 154 bits there. A stash entry adds the way it was last displaced from,
if any, and the number of displacements in its current relocation chain.

Pipeline
--------

=====  ================================================================================
Cycle  Work
=====  ================================================================================
0      the slot's operation, or a relocation or scrub step in an idle slot, with the
       key folded as ``order_id XOR (session << 26)``
1      hash: product of the key with each multiplier, left as a sum and a carry word
2      hash: sum and carry added, top bits give the 4 bucket addresses
3      way RAM reads issued, buckets compared with those of the 4 operations ahead
4      RAM register, key compared with the 64 stash keys
5      X1: rows merged with the rows written by the operations 2 to 4 ahead, lookup
       in the 16 candidates and the stash, lowest and highest free way entry and
       stash entry picked, generation read, symbol resync applied
6      X2: corrections for the operation one ahead, checks, decision
7      W: way rows and stash written, results placed into the slot
8      ``slot_o``, ``tbl_resp_o``
=====  ================================================================================

A slot carries a table operation when it is an event with cause ``CAUSE_NONE``
and type add, cancel, partial cancel, replace or execute, a table read of
``TBL_ORDER`` or ``TBL_SYMBOL``, or a symbol resync. Every other slot, the
empty slot behind a replace included, is idle for the table. An idle slot
takes a relocation step or a scrub step. When both are waiting they take idle
slots in turn.

Forwarding
----------

Table state changes only at W, one operation a cycle. The RAM data of an
operation at X1 misses the rows written by the three operations 2 to 4 ahead.
W presents its finished rows and two registers keep the rows written in the
two cycles before. For each way the youngest of them with the same bucket
address replaces the RAM word. The stash search of cycle 4 is brought up to
date at X1 for the stash entries written by the operations 2 and 3 ahead, and
the stash view overlays the write at W. X1 therefore sees the table as the
operation two ahead left it.

X2 corrects what X1 found for the operation one ahead, which is at W:

=============================================  ================================================
Operation one ahead                            Correction at X2
=============================================  ================================================
same key                                       its result for the key replaces the lookup
displaced the found entry into the stash       the entry is found in that stash entry
wrote the found place, or cleared it as stale  the key is absent
took the lowest free entry picked at X1        the highest one is used, when it differs
freed an entry of one of the buckets           that entry is free when none other is
freed a stash entry                            that stash entry is free when none other is
=============================================  ================================================

Same-key and same-bucket matches against the operations ahead are computed at
cycles 2 and 3, where keys and bucket addresses are known, and carried along.
The read-modify-write loop at X2 is a multiplexer in front of the quantity
compare and subtract.

Operations
----------

=================  =============================================================  ====================
Operation          Outcome                                                        Cause when rejected
=================  =============================================================  ====================
add                the key's own stale entry if held, else the first free         ``DUP_ORDER`` when
                   candidate in position then way order, else the first free      live, else
                   stash entry                                                    ``TABLE_FULL``
cancel             entry removed                                                  see below
partial, execute   quantity reduced, entry removed at zero                        see below
replace            price and quantity replaced, add time kept                     see below
table read         the live entry for ``TBL_ORDER``, the generation in bits 7:4
                   for ``TBL_SYMBOL``
symbol resync      generation of the symbol incremented at X1
=================  =============================================================  ====================

For cancel, partial cancel, replace and execute the checks are made in the
order of the specification: ``UNKNOWN_ORDER`` when the key is not held,
``STALE_ORDER`` when it is held only with an old generation,
``FIELD_MISMATCH`` when participant, symbol or side differ, and
``OVER_RESTING`` when a partial cancel or execute exceeds the resting
quantity. A key is held in at most one place, because an add of a key held
stale overwrites that entry in place.

=======================  ===========================================================
Field                    Value
=======================  ===========================================================
``ot.found``             1 when the key was live before the event
``ot.participant``       stored participant, or the add's
``ot.add_time``          stored add time, or bits 31:0 of the add's timestamp
``ot.price``             stored price before the event, or the add's price
``ot.qty_before``        stored quantity, 0 for an add
``ot.qty_after``         quantity after the event, 0 when removed
``op`` of an add         ``BOOK_ADD`` of the quantity at the price
``op`` of a cancel       ``BOOK_SUB`` of the resting quantity at the stored price
``op`` of a partial      ``BOOK_SUB`` of the message quantity at the stored price
cancel or an execute
``op`` of a replace      ``BOOK_SUB`` of the old quantity at the old price
=======================  ===========================================================

Symbol and side of ``op`` are those of the stored order. A rejected event
carries ``BOOK_NONE``, and its ``ot`` holds the stored order for
``DUP_ORDER``, ``FIELD_MISMATCH`` and ``OVER_RESTING`` and is zero otherwise.
An accepted replace puts ``BOOK_ADD`` of the new quantity at the new price,
with ``op.second`` set, into the following slot, which the merge leaves
empty. That slot keeps kind ``SLOT_EMPTY``. Slots that are not table
operations leave with ``ot`` and ``op`` zero. A ``TBL_ORDER`` read of a key
that is not live, or of a session of 64 or more, returns zero.

Generations and the scrubber
----------------------------

An entry is stale when its generation differs from the current generation of
its own stored symbol, which need not be the symbol of the message that finds
it. A stale entry reads as absent and counts as a free place.

The register block holds a symbol resync until ``resync_ready_o`` is high, so
stale entries belong to at most one symbol at a time, the one last
resynchronized. The table keeps that symbol and its generation in the stale
symbol register and tests every entry against it. This avoids a generation
lookup per candidate entry and stash entry. A resync that arrives while
``resync_ready_o`` is low breaks this rule and is flagged by an assertion.

A resync restarts the scrub pass as it enters the table. The pass reads
bucket address 0 to ``BUCKETS - 1`` in all 4 ways, clears the stale entries it
finds, and ends with a step that clears every stale stash entry.
``resync_ready_o`` rises two cycles after that last step has written. It also
falls a cycle after the resync enters, which is safe because the register
block offers no further command until the resync has left the pipeline. A pass
needs ``BUCKETS + 1`` idle slots, or at most twice as many while relocation
also waits. Relocation drops a stale stash entry instead of moving it, and a
stale entry is never displaced, so no stale entry can move behind the scrub
pointer. Orders stale at the resync are therefore gone when the pass ends,
and a generation cannot wrap onto a live entry.

A cancel, partial cancel, replace or execute whose key is not live gets
``STALE_ORDER`` when the message's symbol equals the stale symbol register,
and ``UNKNOWN_ORDER`` otherwise. The register is set by the first resync after
reset (a valid bit marks it) and only a later resync changes it, so the cause
is the same before and after the scrubber removes an old entry of the key.
The comparison is made at X1 and carried in the view, so an event just
behind a resync sees the new stale symbol.

Relocation
----------

The relocation engine picks a stash entry that is valid, has no step in flight
and is not parked, starting after the candidate of its last turn, one entry a
cycle ahead. The pick comes from a scan of these ready bits that gives, for
every stash position, the first ready entry at or after it. The scan has log
depth and starts from registers, so the candidate register and the rotating
start only select from its result. The engine sends the entry's key down the
pipeline, and several entries can have a step in flight at once. At X2 the
step does nothing when the key is no longer in the stash. A stale entry is
dropped. Otherwise the entry moves to a free candidate entry and
``relocation_o`` pulses. When all 16 candidates are live, the entry displaces
the one at a position chosen by a 16-bit LFSR, avoiding the way it was itself
displaced from, and the displaced order takes its stash entry with the chain's
kick count plus one. A chain that reaches 12 kicks is parked. Parked entries
are tried again after any entry of a way is freed, a scrub step clears an
entry, or a symbol resync passes W.

``stash_full_o`` pulses when every stash entry becomes valid and live.

Relocation has a turn in every idle slot in which it holds a candidate, and
while a scrub pass is pending it takes turns with the scrubber. A turn moves
the rotating start past the candidate even when the candidate has been
removed since it was picked, and the slot then goes to the scrubber or stays
unused. A waiting entry therefore gets a step by relocation's 64th turn
after it became ready: at most one turn whose candidate was picked before
it, and one for each other entry ahead of it in the rotation. With a
scrubber turn before each of them, and the first idle slot, in which the
candidate can be missing, it lets at most 128 idle slots pass. This is the
bound of the specification. Without the move on a missed turn, a stream of
adds into the stash, each cancelled just before its turn, held an entry
further on in the rotation back for as long as the stream went on
(``starve``).

Table full
----------

An add is refused with ``TABLE_FULL`` only when X2 finds no free candidate
entry and no free stash entry after its corrections. No free place is lost
on the way. X1 picks the lowest and the highest free candidate entry and the
lowest and the highest free stash entry, and the operation one ahead writes
at most one of each, so a second free place survives whenever there was one.
A place freed by the operation one ahead is taken when X1 found none.
Stale entries count as free at X1, and a stash entry with a relocation step
in flight stays live until that step moves it. An add of a key that is held
only by a stale entry reuses that entry. With 80 live orders on one set of
four candidate buckets, the 16 candidate entries and the 64 stash entries
are all live, so the next add of that set is refused.

Initialization
--------------

After reset the table writes zero to one bucket row of every way a cycle, for
``BUCKETS`` cycles, and then raises ``init_done_o``. The stash, generations
and all pipeline registers are reset. Events must not reach the table before
``init_done_o``, and an assertion checks it. A ``TBL_ORDER`` read during the
sweep returns zero. Symbol resyncs and ``TBL_SYMBOL`` reads act as usual.

Timing and area
---------------

The unit alone at full size, from ``make synth-vq_order_table`` at the slow
corner before layout. The RAM wrapper builds each way from 64-row register
file tiles.

===============================  ==========================================
Figure                           Value
===============================  ==========================================
cells                            368,259, of them 37,855 registers
RAM macros                       5,632 (4 ways of 8,192 x 648)
area                             1,343,800, of it 1,291,553 in macros
worst slack, all paths           +27.1 ps (slot output into 120 fF)
worst slack, register to         +193.8 ps (X1 view at stage 6)
register
stash candidate pick             +223.3 ps
estimate after layout            missed by 46 ps, on ``init_done_o``
===============================  ==========================================

The unit meets the core clock before layout, input paths included under the
unit's input budget of 30% of the period and outputs under their budget of
30% into the loads of the whole design. The worst path between registers
runs from the write record at W to the view register of stage 6. The hash product is carried from stage 1 to stage 2 as a sum and a
carry word, and the key of stage 1 does not wait for the relocation issue
decision. The estimate after layout is the synthesis tool's own, with wires
and clock tree.

The lowest and highest picks of the lookup and the stash view are instances
of the library's priority encoder (``vq_priority_encoder``), which synthesis
builds as a chain of AND-OR cells. The relocation candidate does not use it,
because such a chain between the candidate register and its own input missed
the clock by 39.4 ps. A tree form of the encoder was also synthesized and made
the X1 view miss by 65.1 ps, so the encoder stays a scan.

Requests that meet
------------------

==================================================  ===========================================
Requests                                            Outcome
==================================================  ===========================================
two operations on one key in consecutive slots      the second sees the first's result
operations on keys that share a bucket              each sees the bucket as the ones ahead
                                                    left it
an add and the removal just ahead of it             the freed entry is available to the add
an event and a relocation step on its key           as if the step had run in the slot before
an event and a displacement of its entry            the event finds the entry in the stash
an event just behind a symbol resync                the event sees the new generation
an event on a stale key and the scrub step that     the cause is set by the message's
clears it                                           symbol alone, before and after the step
==================================================  ===========================================

Verification
------------

The pipeline model (``make model-order``) was written before the RTL and is
described in Protocol models, section Order table pipeline model.

``vq_order_check`` follows one order key through the table. It is left out
of synthesis. It keeps the key's state from the results that leave the
table and checks three rules:

* every result on the key (cause, found flag, quantity before) follows from
  the results before it, so an operation sees the last update of its key
  wherever the pipeline holds it;
* after every operation the key is held in exactly one entry of its
  candidate buckets or the stash while it is live, with the quantity of its
  last result, and in none while it is not, so no operation, displacement or
  move loses or copies it;
* every add refused with ``TABLE_FULL`` finds all its candidate entries and
  all stash entries live, with liveness taken from a generation table of
  the checker's own.

``vq_order_reloc_check`` keeps, for every stash entry, its own count of the
idle slots the entry waits and of the steps of its relocation. It asserts
the two bounds of the specification (``a_reloc_wait_bound``,
``a_reloc_step_bound``) and that a step is issued only for a waiting entry
(``a_reloc_step_waiting``). It is also left out of synthesis. A copy that
allows a 13th exchange fails ``a_reloc_step_bound`` in ``stash_full``, and
the top-level bound monitor in ``make test-top-stash``.

The table instantiates both checkers, so they run in every unit and top-level
simulation. There ``vq_order_check`` takes the key of the next accepted add
whenever its key is not live. The key stays live across symbol resyncs and
becomes stale when a resync of its own symbol leaves the table. The unit
testbench adds a second key checker on a key it chooses, which stops at the
first resync. The formal proof uses both checkers with immediate assertions.

``test-order`` runs the unit testbench against a reference table of its own.
Tables of 4 or 16 buckets a way make keys collide. The testbench counts the
collisions it reaches (event behind a relocation step on its key, displaced
entry found, free entry taken, freed entry used, freed stash entry used) and
fails when one it aims at is missing.

================  =========  ======================================================
Test              Buckets    Content
================  =========  ======================================================
chains            4, 256     same-key chains at every spacing from 0 to 10 slots,
                             every reject cause, slots that pass unchanged
traces            4          model counterexamples on a stash of 2, then events on
                             the same keys while relocation moves them
relocation        4, 16      random events on an over-full table, also from a
                             random register state
stash_full        4          80 keys sharing all buckets, table-full adds, a
                             removal and an add behind it at every spacing
generations       4, 256     resync between events, stale orders, 17 resyncs of
                             one symbol
load              256, 8192  90% load, events in one slot of three, 20,000 events
                             of churn, stash drained after 2,000 idle slots
reset             256        reset in mid-traffic, event in the first cycle after
                             the sweep
mixed             8192       chains and random events at full size
drain             4          a stash entry cancelled 0 to 10 slots ahead of the
                             first idle slot, then 40 rounds of stash entries with
                             holes and one free candidate entry each, all moved
                             within 100 cycles
starve            4          an order in the last stash entry while 200 adds
                             into the stash are each cancelled just before
                             their turn
resync            256        the first order after reset held across resyncs of
                             other symbols, of a symbol without orders and out
                             of range, with every event kind just behind or
                             ahead of a resync, then a resync of its own symbol
================  =========  ======================================================

A monitor checks every relocation step against the stash registers of its
issue cycle: the entry is valid, has no step in flight and holds the step's
key. It also counts the idle slots that every add placed in the stash waits
for its first step, and fails past the bound of the specification. The 100
cycles of ``drain`` are that test's own bound on emptying the stash (at most
4 were seen). In ``starve`` the last entry waits 2 idle slots. The earlier
engine, which did not move on at a missed turn, let it wait 198, until the
stream of adds ended.

At 90% load, 20.4% of the adds of the churn went to the stash at reduced size
and 13.0% at full size, with 2,048 and 1,523 relocations. No add was rejected
with ``TABLE_FULL``.

The formal proof (``make formal-order``) runs on 2 ways of 2 buckets of 2
entries and a stash of 2. Each slot after the sweep carries any add,
cancel, partial cancel, replace or execute of one of 8 fixed keys, or is
empty. Six keys share bucket 0 of both ways, one shares only that of way 0
and one only that of way 1. Fixed keys keep the hash multipliers out of the
solver, which could not reach the depth of a relocation with keys of any
value. Key 0 is watched. The proof runs in two parts:

* from reset, bounded at 18 steps, which reaches a full stash;
* after a fixed start of adds of keys 5 down to 0 and five empty slots, which
  leaves keys 5 to 2 in the ways and keys 1 and 0 in a full stash, bounded at
  28 steps, so every sequence of 14 slots from that state is checked.

Cover traces show what each part reaches. From reset they reach a checked
result at step 13, a checked result while the stash holds entries at step
17, a full stash at step 18, an event behind a relocation step on its key
and an event that finds its entry displaced at step 24, and a relocation at
step 25, so the part from reset checks the stash paths but reaches neither a
full stash nor relocation. After the fixed start they reach a full stash at
step 18, the two collisions with relocation at step 24, a relocation at step
25 and a move of the watched key itself at step 26, all within its 28
steps. ``make formal-order`` runs the four tasks side by side. On 8 cores
shared with other work it took between 214 s and 368 s in three runs, and
341 s with the relocation bounds below, with 101 to 154 s of processor time
per task.

The proof also checks the relocation bounds of ``vq_order_reloc_check``, as
immediate assertions, for the stash of 2: a waiting entry lets at most 4
idle slots pass, a relocation takes at most 13 steps, and a step is issued
only for a waiting entry. The proof's slots carry no symbol resync, so the
scrubber never takes a turn and the longest wait that can occur is 2 idle
slots. The part from reset reaches no relocation step within its 18 steps
(the cover trace of a step after 2 idle slots is at step 21). After the
fixed start, a step after 2 idle slots and the second step of one
relocation are both reached at step 27, within the 28 steps, so the wait
bound is checked there at the longest wait the proof allows. The 13 steps
of a relocation lie far beyond either depth and are left to simulation.

Two faults were planted to test the proof. With the same-key correction at
X2 taken out, the part from reset fails at step 13 on the result and the
place of the key. With a relocation move that leaves its stash entry valid,
the part after the fixed start fails at step 27 on the one-place rule.
