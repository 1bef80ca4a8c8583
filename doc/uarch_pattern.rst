Pattern tracker
===============

The pattern tracker (``vq_pattern``) keeps the spoofing and layering episodes
of the interface specification, section Spoofing and layering, in a pair
table of 4 ways per set. Every slot of the book's output passes through it
with a fixed latency, one slot a cycle. A trade, a pull or a pattern table
read makes one read-modify-write of its set. Every other slot gives the set
to the scrubber. The result of a slot leaves on ``result_o`` for the alert
engine, exactly ``ALIGN`` cycles after the slot arrived.

The work is split between two pipelines. The control pipeline
(``vq_pattern_pairs``) holds each way's tag and the times of its two
episodes, decides which way an event takes and whether an episode is open,
extended or restarted. The totals pipeline (``vq_pattern_totals``) holds the
traded and pulled quantities, the pulled order count, the level map and the
fired bits of each episode, and makes the class tests. The top
(``vq_pattern``) classifies the slot, forms the set, the withdrawn quantity
and the clock step, and runs the initialization sweep and the scrubber.

Ports
-----

==================  ===  ==================================================================
Port                Dir  Description
==================  ===  ==================================================================
``cfg_pending_i``   in   pending configuration, loaded on ``cfg_load_i`` or at an epoch slot
``cfg_load_i``      in   load the active copy now
``slot_i``          in   the book's output slot, one a cycle
``result_o``        out  the slot's kind, port and index, and for a pull that raised a
                         pattern class the classes and the episode after the event
``tbl_resp_o``      out  the table 10 response of a pattern read, in the cycle of its result
``init_done_o``     out  the initialization sweep has finished
``resync_ready_o``  out  low from a symbol resynchronization until the scrubber has made
                         a whole pass that started after it
``eviction_o``      out  one pulse for each way taken from a pair with an open episode
==================  ===  ==================================================================

``ALIGN`` must be at least the internal latency of 15 cycles. The top-level
instance uses ``PDIR_LATENCY + SKETCH_LATENCY``, which is 15, so no delay is
added. A larger value adds output registers.

Pipeline
--------

Stages are counted from the cycle in which a slot is on ``slot_i`` (stage 0).

=====  ======================================================================
Stage  Work
=====  ======================================================================
0      classification and scrubber set, after which the slot's fields, the
       epoch and load strobes and the pending configuration are registered
1      the slot's active configuration, hash products, prices plus the layer
       distance, resting less new quantity, stream-time difference in a low
       and a high part
2      set, withdrawn quantity, clamped clock step
3      set address to the control RAM, lower part of the clock
4      read in flight, upper part of the clock
5      control word from the RAM, generations of its four symbols, ``D - C``
       and ``C - S`` of every episode
6      open bit of every episode, deadline of every way, eviction order, and
       the values that stage 7 needs from the next slot
7      update (way taken, restart or extend, scrub clearing), and the word as
       the next slot sees it
8      control RAM write, totals RAM address of the episode
9      totals read in flight, the newer of two later totals selected
10     totals update
11     totals RAM write, the spoof margin in carry-save form, level count,
       quantity floors
12     the margin's two halves added, fired RAM address
13     spoof and layer tests
14     fired bits resolved, classes raised, result and read response formed
15     ``result_o`` and ``tbl_resp_o`` registers
=====  ======================================================================

Every stage is kept to about one 32-bit carry chain or a compare. The set hash
is a product by a constant, so it is split into the symbol's product with
each half of the constant and the participant's product with the lower half
(only the upper 16 bits of the 32-bit product are kept), added in the next
stage. The spoof test ``Q x SPOOF_DEN > X x SPOOF_NUM`` is made on the
difference of the two products. Its 16 partial products of ``Q`` and the 16
inverted partial products of ``X``, with 16 to complete the negation, are
reduced to a sum and a carry word of 50 bits by 3:2 counters, eight deep.
Stage 12 adds the lower 25 bits and the upper 25 bits for either carry, and
stage 13 selects the upper half and tests the sign.

Pair table
----------

The table is held in three RAMs, all behind ``vq_ram_1r1w`` with a read
latency of 2, as a RAM built from many macros reads.

===========  ========================  =============  ==========================================
RAM          Words                     Bits a word    Contents
===========  ========================  =============  ==========================================
control      one a set                 1,136 (full)   4 ways: participant, symbol, and per trade
                                       1,104 (red.)   side the opened bit, ``g``, ``S``,
                                                      ``L - S`` and ``D``
totals       one an episode            112            ``X``, ``Q``, ``N``, ``M``
fired        one an episode            2              spoof and layer fired bits
===========  ========================  =============  ==========================================

An episode is addressed by set, way and trade side. A control way is the
tag (12 + 10 bits at full size, 8 + 6 reduced) and two episodes of 131 bits:

===========  ====  ============================================================
Field        Bits  Meaning
===========  ====  ============================================================
opened       1     the episode was opened and not yet cleared by the scrubber
``g``        4     the symbol's generation at the opening trade
``S``        48    start, on the tracker clock
``L - S``    30    last trade, below the pattern window
``D``        48    deadline, the last trade's ``C + W``
===========  ====  ============================================================

With ``VQ_RAM_MACROS`` the wrapper builds the RAMs from 64 x 64 register
files:

=======  ========================  ==========================  ==================
Build    Control                   Totals                      Fired
=======  ========================  ==========================  ==================
full     2,048 x 1,136, 576 tiles  16,384 x 112, 512 tiles     16,384 x 2, 8 tiles
reduced  64 x 1,104, 18 tiles      512 x 112, 16 tiles         1,024 bits, registers
=======  ========================  ==========================  ==================

Views and forwarding
--------------------

Deciding a trade needs, for all eight episodes of the set, whether each is
open at the slot's clock and how far its deadline lies ahead. These depend
on the clock, so they cannot be stored. Each copy of a set word in flight
carries a view beside it. The view holds, per episode, the open bit,
``D - C`` and ``C - S``, and per way the later open deadline and whether the
way holds the key of the slot that will use the view. Six order bits, one
per pair of ways, give the eviction order. A view belongs to one slot's clock.

The view of the word read from the RAM is formed in stages 5 and 6 for the
slot's own clock. A word in flight is held as seen from the slot in stage 7,
and moves on to the next slot's clock each cycle. ``D - C`` falls by the
next slot's clock step and ``C - S`` grows by it. An episode whose ``D - C``
would go below zero closes, and so do both episodes of a way whose symbol is
resynchronized by the slot in stage 7. The order bits need no change,
because every deadline moves by the same step. A way whose later deadline
passes is free and is never evicted, and a way becomes held again only by
an allocation, which sets its order bits.

The control RAM is written in stage 8, and a read in stage 3 sees only the
writes of earlier cycles, so five updates ahead of a read are not yet in the
RAM. The update one ahead reaches stage 7 straight from the write stage. The
updates two to five ahead are copied from the write stage while the read is
in flight (stages 3 to 6), each copy moved on with the write stage. Stage 7
takes the write stage when the slot ahead used the same set, else the newest
copy, else the word read. Every access (trade, pull, read or scrub) passes
its word through the write stage, so a read or a scrub is also seen by the
slots behind it.

The totals are read in stage 8, after the way is known, and updated in
stage 10. The totals of the three updates ahead are taken from the stage 11
and 12 registers, the nearest first. A restart takes zero. The fired bits
are read in stage 12 and resolved in stage 14 in the same way, from the
three resolutions ahead. The class tests run on the totals after the update,
so a fired bit is known only in stage 14. Keeping the fired bits out of the
control word keeps the loop of stage 7 short, and the loops of stages 10 and
14 are one 32-bit add and one OR.

Update
------

Stage 7 closes the loop of the control word in one cycle. A trade takes the
pair's own way (the way whose tag matches and that is not free), else the
lowest free way, else the earliest way by the order bits. A new way gets the
tag, a restarted episode and a cleared other episode. The restart or
extension sets ``L - S`` to the age, ``D`` to ``C + W``, formed in stages 5
and 6, and for a restart ``S = C`` and ``g`` from the generation table. The
new view of the episode, ``W`` less the next step and its sign, is formed in
stage 6. The order bits of the way taken are recomputed from ``W`` and the
kept episode's deadline against each other way's later deadline. The way is
taken first when both are not later (lower way) or earlier (higher way), so
ties go to the lower way.

A pull looks up the pair's way and the episode of the opposite side. It is
counted when that episode is open and the withdrawn quantity is not zero,
and changes only the totals. A read selects the way and side of its command
data. A scrub clears every episode that is not open. The access, with the
episode's address and its view, goes on to the totals.

Tracker clock
-------------

The clock ``C`` is 48 bits. Each slot adds ``min(T' - T, 2^30)``, where
``T`` is the stream time of the slot before and ``T'`` its own, so every
message that raises stream time steps it and no other slot does. The sum is
formed in a 32-bit lower part in stage 3, whose carry enters the upper part
in stage 4.

No stored time aliases. An open episode has ``0 <= D - C <= W`` and
``D - S <= 2W``, below 2^31. The view tests ``D - C`` modulo 2^48 for
``[0, 2^31)``, and takes the low 31 bits of ``C - S`` as the age. A closed
episode is wrongly seen open only if ``C - D`` reaches 2^48 - 2^31 while its
opened bit is still set. The scrubber clears it at its next visit. Any slot
without a trade, a pull or a pattern read scrubs one set, and the
specification's rates leave at least two thirds of the slots so, less a
burst of the 64 messages that the message FIFOs hold. A pass over 2,048 sets
therefore ends within 4,096 slots, in which ``C`` moves at most 2^42, far
below 2^48.

Generations are 4 bits. A symbol resynchronization waits until the scrubber
has finished a pass that started after the previous one, so an episode of
an old generation is cleared before its generation can come round again.

Scrubber, sweep and resynchronization wait
------------------------------------------

The scrubber takes the sets in turn. Its visit is an access like any other,
through the same forwarding, and clears only episodes that are not open, so
it changes no outcome.

After a core reset the sweep writes zero to every control word, one set a
cycle (2,048 cycles at full size, 64 reduced), and ``init_done_o`` rises
after it. A zero control word has every episode closed. The totals and fired
RAMs are not swept. An episode's totals and fired bits are written by the
trade that opens it before anything reads them, and a read of a closed
episode answers zero. Slots are not classified as accesses during the sweep,
and a pattern read then answers zero.

``resync_ready_o`` is a register and falls in the cycle after a symbol
resynchronization with an index below ``SYMBOLS``. The control unit runs one
command at a time, so that is early enough. The scrubber's visit in that slot does not count,
because it still sees the old generation. The output rises after the
scrubber has visited set 0 and then the last set, which takes at most two
passes.

Requests that meet
------------------

=================================================  ==================================================
Requests                                           Outcome
=================================================  ==================================================
two events of one pair, or of two pairs of one     the later one sees the earlier one's update,
set, in consecutive slots or further apart         allocation and eviction included
a pattern read and an event on its set in the      the read returns the state after the event
slot before
a scrubber visit and an event on one set           as if the visit had run in its own slot, and
                                                   it changes no outcome
a symbol resynchronization and an event behind it  the event sees the symbol's episodes closed
=================================================  ==================================================

Latency and synthesis
---------------------

The tracker's internal latency is 15 cycles. The unit is synthesized alone
at full size at the slow corner by ``make synth-vq_pattern``, with the
figures below.

=================================  ====================================
Figure                             Full size, slow corner
=================================  ====================================
cells                              121,224
registers                          21,884
area                               269,843 um2, of which 251,339 um2 in
                                   1,096 register-file macros
worst slack at 1,739 ps            56.9 ps, register to register
slack by synthesis's estimate of   15 ps
the layout
=================================  ====================================

The latest path runs from the set compare with the write stage in stage 6
to the copy of the control word that the next slot sees. Two paths were
changed after synthesis showed them. The final adds of the spoof margin are
written with a prefix network (``half_add``), because synthesis built them
as ripple chains that missed the period by 0.7 ps. The epoch strobe, the
load strobe and the pending configuration are registered before they select
the slot's configuration, because in the whole ``vq_top`` the book's epoch
output reached every configuration bit through an unbuffered fan-out and
missed by 156.4 ps. The selection therefore belongs to stage 1, and its
outcome is unchanged.

The reduced build of the unit alone was laid out by ``make pnr
PNR_TOP=vq_pattern`` on the present RTL, with the layout configuration and
constraints of the synthesis chapter and a port clock latency for each
corner.

==============================  ==========================================
Figure                          Reduced size, routed
==============================  ==========================================
cells after synthesis           68,895, with 18,589 registers and 34 macros
die                             234 x 234 um
setup slack, WC and BC          241.8 ps and 812.7 ps
hold slack, WC and BC           45.5 ps and 17.6 ps
hold buffers                    3,304
unrouted nets, DRC violations   0 and 0
routed netlist against the RTL  equivalent
==============================  ==========================================

Assertions
----------

===============================  ==============================================================
Assertion                        Checks
===============================  ==============================================================
``a_pattern_result_aligned``     ``result_o`` carries the kind, port and index of the slot 15
                                 cycles before
``a_pairs_one_pair_per_set``     no two held ways of a set have the same pair after an update
``a_pairs_one_own``              at most one own way is found
``a_pairs_closed_counted``       a pull is never counted on a closed episode
``a_totals_read_closed``         a read of a closed episode returns zero
``a_pairs_req_in_init``          no access and no write while the sweep runs
``a_pattern_outputs_known``      outputs are never unknown outside reset
===============================  ==============================================================

Verification
------------

The unit testbench (``dv/unit/pattern``) and the bounded proof
(``dv/formal/pattern``) share one checker, ``vq_pattern_check``. It holds a
reference written from the interface specification, section Spoofing and
layering, that applies one slot at a time to a table with exact 64-bit
times, and compares the tracker with it at its outputs and at every write of
its three RAMs.

=====================  ==================================================================
Assertion              Checks
=====================  ==================================================================
``a_result``           ``result_o`` equals the reference's result of the slot ``ALIGN``
                       cycles before
``a_resp``             each pattern table response equals the reference's, in order
``a_resp_due``         each response comes within ``ALIGN`` cycles of its read
``a_eviction``         eviction pulses match the reference's evictions, at most ``ALIGN``
                       cycles late
``a_control``          every control word written in stage 8 against the reference's set
                       after the writing slot: an episode open in the reference is stored
                       with its tag, ``g``, ``S``, ``L - S`` and ``D`` exactly, and one
                       closed in the reference reads closed by its opened bit, generation
                       or deadline
``a_totals``           the totals written in stage 11 of an episode open in the reference
``a_fired``            the fired bits written in stage 15 of an episode open in the
                       reference
=====================  ==================================================================

The write checks find a fault in the update or the forwarding at the slot
that makes it, before it can be hidden by a later event or reach a result.
They reach the RAM ports through hierarchical references, so the tracker
needs no ports for verification.

``make test-pattern`` runs the testbench eight times, with the checker's
assertions on.

=================================  ==========================================================
Run                                Content
=================================  ==========================================================
directed, seed 1                   trade and pull in both orders, two to four pairs of one
                                   set back to back and interleaved, evictions by deadline
                                   and on a tie, expiry at the slot's own step, reads right
                                   after an event, restarts, requotes, epochs and loads,
                                   suspect, quarantined and resynchronized symbols,
                                   generation wrap, stream-time jumps, enables, saturation
                                   and layer distances, each also against hand-worked counts
random, seeds 2 and 3              60,000 slots over three sets, then 15,000 over two
random, seed 4                     the same with two sets throughout
reset, seed 5                      a core reset in mid-traffic and an event in the first
                                   slot after the sweep
reset, seeds 6, 7 and 11           the same with the tracker's registers starting random
=================================  ==========================================================

The proof (``make formal-pattern``) runs on two sets of four ways over four
participants and four symbols. Prices lie around fixed best prices,
quantities are 1 to 7, stream time steps by 0, 1, 3 or 2^30 + 1 ns at a
message, the window is 3 or 6 ns at every slot, and the merge leaves an
empty slot behind every replace. At most three messages or resyncs follow
the sweep, and reads may come in any slot. The first slot after the sweep
arrives in cycle 3.

======  =====  =============================================================  ============  ======
Task    Depth  Checked                                                        Time          Result
======  =====  =============================================================  ============  ======
prove   20     results of the first two slots after the sweep, reads and      4 min 9 s     pass
               evictions up to the slot after them
write   15     control words written by the first four slots after the        7 min 26 s    pass
               sweep, totals written by the first
cover   22     five back-to-back messages into one set, an eviction, a        2 min 22 s    pass
               spoof, an open read
======  =====  =============================================================  ============  ======

The times were taken with the three tasks running side by side on a shared
machine, so ``make formal-pattern`` takes about 7.5 minutes. The proof is
bounded and says nothing about longer traces. Each further slot makes the
write task about fifteen times harder: the check of the fifth slot after the
sweep did not finish within four minutes, with every stream-time step and
window allowed or with steps of 0 and 1 ns and the shorter window alone. Five
back-to-back events into one set, which take in every forwarding distance
and a read of a word written by an event, are therefore reached by the cover
task and checked in simulation, not by the proof.
