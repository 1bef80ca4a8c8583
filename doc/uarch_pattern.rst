Pattern tracker
===============

The pattern tracker (``vq_pattern``) keeps two kinds of episode of the
interface specification in two pair tables of 4 ways per set. The spoofing
table holds the spoofing and layering episodes, and the momentum table holds
the momentum ignition episodes. Every slot of the book's output passes
through the tracker with a fixed latency, one slot a cycle. Each table makes
at most one read-modify-write of one set per slot. A slot that accesses
neither table gives the same set of both tables to the scrubber. The result
of a slot leaves on ``result_o`` for the alert engine, exactly ``ALIGN``
cycles after the slot arrived.

Both tables have the same structure. An opening event on one side opens or
extends the episode of that side, and a counted event on the other side
counts into it. The control pipeline (``vq_pattern_pairs``) is therefore
instantiated once for each table. It holds each way's tag and the times of
its two episodes, decides which way an event takes and whether an episode
is open, extended or restarted. Each table has its own totals pipeline,
which updates the episode totals and fired bits and makes the class tests
(``vq_pattern_totals`` for spoofing, ``vq_pattern_momentum`` for momentum).
Both keep their totals and fired bits in the same episode store
(``vq_pattern_store``), instantiated once for each kind of word.
The top (``vq_pattern``) classifies the slot, forms the hash products and
the exit limit, keeps the symbol generations, runs the initialization sweep
and the scrubber, and forms the result. The event stage
(``vq_pattern_events``, instance ``u_events``) turns the slot into one event
of each table in stage 2, with its set, the withdrawn quantity and the clock
step. The event (``pat_event_t``) names its kind for what both tables do: an
``opening`` event, a ``counted`` event, a read, a scrub or a
resynchronization. The access that a counted event passes to the totals is
``ACT_COUNT``.

=====================  =============  ===========================  ===================
Table                  Opening event  Counted event                Episode side
=====================  =============  ===========================  ===================
spoofing               trade          pull                         trade side ``B``
momentum               drive          exit                         drive side ``u``
=====================  =============  ===========================  ===================

An execute is a trade in the spoofing table and an exit in the momentum
table. A replace is a pull in the spoofing table and can be a drive in the
momentum table. Both tables are updated in the same slot, each as if the
other did not exist.

Ports
-----

=======================  ===  ==============================================================
Port                     Dir  Description
=======================  ===  ==============================================================
``cfg_pending_i``        in   pending configuration, loaded on ``cfg_load_i`` or at an epoch
                              slot
``cfg_load_i``           in   load the active copy now
``slot_i``               in   the book's output slot, one a cycle
``result_o``             out  the slot's kind, port and index, the pattern classes raised
                              and beats 9 to 11 of the alert record
``tbl_resp_o``           out  the response of a table 10 or 11 read, in the cycle of its
                              result
``init_done_o``          out  the initialization sweep has finished
``resync_ready_o``       out  low from a symbol resynchronization until the scrubber has
                              made a whole pass that started after it
``eviction_o``           out  one pulse for each spoofing way taken from a pair with an
                              open episode
``momentum_eviction_o``  out  one pulse for each momentum way taken from a pair with an
                              open episode
=======================  ===  ==============================================================

Every output is driven straight from a register, with no logic between the
register and the port, and that register drives only the output. Where the
tracker's own logic needs the same value, it reads a copy of its own. The
result and the response are merged from both tables in stage 14 and
registered in stage 15. ``init_done_o`` has a register of its own beside the
sweep flag, and ``resync_ready_o`` one beside the ready flag that the
scrubber reads.

``result_o.raised`` holds spoof (bit 0), layer (bit 1) and momentum (bit 2).
One event raises classes of one kind at most, because pulls raise spoof and
layer and exits raise momentum. ``result_o.evidence`` holds beats 9 to 11 of
the alert record, zero when nothing is raised:

====  ==========================================  ==========================================
Beat  Spoof or layer                              Momentum
====  ==========================================  ==========================================
9     63:32 ``X``, 31:0 ``Q``                     63:32 ``R``, 31:0 ``Rx``
10    63:48 ``N``, 40 trade side, 37:32 bits set  63:32 ``K``, 31:0 ``E``
      in ``M``, 31:0 ``M``
11    31:0 ``C - L``                              63:48 ``V``, 40 direction ``u``, 31:0
                                                  ``C - S``
====  ==========================================  ==========================================

``ALIGN`` must be at least the internal latency of 15 cycles. The top-level
instance uses ``PDIR_LATENCY + SKETCH_LATENCY``, which is 15, so no delay is
added. A larger value adds output registers.

Pipeline
--------

Stages are counted from the cycle in which a slot is on ``slot_i`` (stage 0).
The two control pipelines run side by side in stages 3 to 8 and the two
totals pipelines in stages 8 to 14.

=====  ======================================================================
Stage  Work
=====  ======================================================================
0      classification and scrubber set, after which the slot's fields, the
       epoch and load strobes and the pending configuration are registered
1      the slot's active configuration, hash products, prices plus the layer
       distance, resting less new quantity, stream-time difference in a low
       and a high part, the drive's price test and the exit limit
2      set of each table, withdrawn quantity, clamped clock step
       (``vq_pattern_events``)
3      set addresses to the control RAMs, lower part of the clock
4      reads in flight, upper part of the clock
5      control words from the RAMs, generations of their symbols, ``D - C``
       and ``C - S`` of every episode
6      open bit of every episode, deadline of every way, eviction order, the
       values that stage 7 needs from the next slot, and the word that stage
       7 updates, selected and registered
7      update (way taken, restart, extension or late drive, scrub clearing),
       and the word as the next slot sees it
8      control RAM writes, totals RAM addresses of the episodes
9      totals reads in flight, the newer of two later totals selected
10     totals updates, the exit's price test beside the exit quantity's sum
11     totals RAM writes, the spoof margin in carry-save form, level count,
       quantity floors, the momentum move ``K - R`` or ``R - K``, drive and
       exit floors
12     the margin's two halves added, the move against ``IGN_TICKS``, fired
       RAM addresses
13     spoof and layer tests, momentum test registered
14     fired bits resolved, classes raised, evidence beats and read
       responses formed and merged
15     ``result_o`` and ``tbl_resp_o`` registers
=====  ======================================================================

Events of a symbol that is suspect or quarantined change no episode, with the
flags after the event's own book operations. Stage 0 drops an event whose own
slot carries either flag. The second book operation of a replace rides the
empty slot behind it, which is on ``slot_i`` while the replace is in stage 1,
so stage 1 also drops the replace's pull and drive when that slot carries
``op.second`` with ``suspect`` set.

Every stage is kept to about one 32-bit carry chain or a compare. The set hash
is a product by a constant, so it is split into the symbol's product with
each half of the constant and the participant's product with the lower half
(only the upper 16 bits of the 32-bit product are kept), added in the next
stage. The spoof test ``Q x SPOOF_DEN > X x SPOOF_NUM`` is made on the
difference of the two products. Its 16 partial products of ``Q`` and the 16
inverted partial products of ``X``, with 16 to complete the negation, are
reduced to a sum and a carry word of 50 bits by the library's carry-save
reducer (``vq_carry_save``). Stage 12 adds the lower 25 bits and the upper 25
bits for either carry with the library's prefix adder (``vq_prefix_adder``),
and stage 13 selects the upper half and tests the sign. The momentum move is
formed by the same prefix adder. No test divides.

Pair tables
-----------

Each table is held in three RAMs, all behind ``vq_ram_1r1w`` with a read
latency of 2, as a RAM built from many macros reads. An episode is addressed
by set, way and side, as ``{set, way, side}``, in the totals and fired RAMs.

==================  ==============  =============  ==========================================
RAM                 Words           Bits a word    Contents
==================  ==============  =============  ==========================================
spoofing control    one a set       1,136 (full)   4 ways: participant, symbol, and per trade
                                    1,104 (red.)   side the opened bit, ``g``, ``S``,
                                                   ``L - S`` and ``D``
spoofing totals     one an episode  112            ``X``, ``Q``, ``N``, ``M``
spoofing fired      one an episode  2              spoof and layer fired bits
momentum control    one a set       896 (full)     4 ways: participant, symbol, and per
                                    864 (red.)     direction the opened bit, ``g``, ``S``
                                                   and ``D``
momentum totals     one an episode  145            ``R``, ``Rx``, ``Rv``, ``K``, ``V``, ``E``
momentum fired      one an episode  1              momentum fired bit
==================  ==============  =============  ==========================================

A control word holds way 3 in its top bits down to way 0 in its bottom bits.
Each way holds, from the top, the participant (12 bits full, 8 reduced),
the symbol (10 bits full, 6 reduced), the episode of side 1 and the episode
of side 0. Side 0 is the bid trade side in the spoofing table and the up
direction in the momentum table. An episode holds, from the top:

===========  ====  ============================================================
Field        Bits  Meaning
===========  ====  ============================================================
opened       1     the episode was opened and not yet cleared by the scrubber
``g``        4     the symbol's generation at the opening event
``S``        48    start, on the tracker clock
``L - S``    30    last trade, below the pattern window (spoofing table only)
``D``        48    deadline, the last extension's ``C + W``
===========  ====  ============================================================

A spoofing episode is 131 bits and a momentum episode 101. The momentum
table leaves ``L - S`` out of its RAM (parameter ``KEEP_LAST``), and reads it
as zero.

A totals word holds its fields from the top down:

===========  ===============================  ==================================
Table        Field and bits                   Meaning
===========  ===============================  ==================================
spoofing     ``X`` 111:80                     traded quantity
             ``Q`` 79:48                      pulled quantity
             ``N`` 47:32                      pulled orders
             ``M`` 31:0                       level map
momentum     ``R`` 144:113                    drive side's best before the
                                              opening drive
             ``Rx`` 112:81                    exit side's best before the
                                              opening drive, zero without one
             ``Rv`` 80                        the exit side had a best
             ``K`` 79:48                      peak drive price
             ``V`` 47:32                      drive count
             ``E`` 31:0                       counted exit quantity
===========  ===============================  ==================================

With ``VQ_RAM_MACROS`` the wrapper builds the RAMs from 64 x 64 register
files. Words narrower than half a tile share a row.

=======  ====================  ==========================  =======================
Build    Table                 Control                     Totals, fired
=======  ====================  ==========================  =======================
full     spoofing              2,048 x 1,136, 576 tiles    16,384 x 112, 512 tiles
                                                           16,384 x 2, 8 tiles
full     momentum              2,048 x 896, 448 tiles      16,384 x 145, 768 tiles
                                                           16,384 x 1, 4 tiles
reduced  spoofing              64 x 1,104, 18 tiles        512 x 112, 16 tiles
                                                           1,024 bits, registers
reduced  momentum              64 x 864, 14 tiles          512 x 145, 24 tiles
                                                           512 bits, registers
=======  ====================  ==========================  =======================

The full build thus has 2,316 tiles and the reduced build 72. The momentum
totals word of 145 bits takes three tile columns, so 47 bits of each of its
rows are unused.

Views and forwarding
--------------------

Both control pipelines forward in the same way. Deciding an opening event
needs, for all eight episodes of the set, whether each is
open at the slot's clock and how far its deadline lies ahead. These depend
on the clock, so they cannot be stored. Each copy of a set word in flight
carries a view beside it. The view holds, per episode, the open bit,
``D - C`` and ``C - S``, and per way the later open deadline and whether the
way holds the key of the slot that will use the view. Six order bits, one
per pair of ways, give the eviction order. A view belongs to one slot's clock.

The view of the word read from the RAM is formed in stages 5 and 6 for the
slot's own clock. A word in flight is held as seen from the slot in stage 7,
and moves on to the next slot's clock each cycle. ``D - C`` falls by the
next slot's clock step and ``C - S`` grows by it. These subtracts and adds,
and ``D - C`` and ``C - S`` of the word read, are each split at bit 16: the
upper half is formed for both carries of the lower half, which only selects
it (``split_sum`` and ``split_difference`` of the package), so no carry runs
across all 32 bits. An episode whose ``D - C`` would go below zero closes,
and so do both episodes of a way whose symbol is resynchronized by the slot
in stage 7. The order bits need no change, because every deadline moves by
the same step. A way whose later deadline
passes is free and is never evicted, and a way becomes held again only by
an allocation, which sets its order bits.

The control RAM is written in stage 8, and a read in stage 3 sees only the
writes of earlier cycles, so five updates ahead of a read are not yet in the
RAM. The update one ahead reaches stage 7 straight from the write stage. The
updates two to five ahead are copied from the write stage while the read is
in flight (stages 3 to 6), each copy moved on with the write stage. The word
of stage 7 (``in_word_q``) is selected in stage 6 and registered: the word
that the write stage is forming when the slot ahead uses the same set, else
the newest copy, else the word read. The select drives every bit of the word
and its view (1,774 bits at full size, 1,742 reduced), so it is kept off the
loop through stage 7. The register holds the same word that a select at the
start of stage 7 would give. An event therefore sees the access of its set
that lies one, two, three, four or five slots ahead of it. Every access
(opening event, counted event, read or scrub) passes its word through the
write stage, so a read or a scrub is also seen by the slots behind it.

The totals are read in stage 8, after the way is known, and updated in
stage 10. The totals of the three updates ahead are taken from the stage 11
and 12 registers, the nearest first. A restart takes zero. The fired bits
are read in stage 12 and resolved in stage 14 in the same way, from the
three resolutions ahead. The class tests run on the totals after the update,
so a fired bit is known only in stage 14. Keeping the fired bits out of the
control word keeps the loop of stage 7 short, and the loops of stages 10 and
14 are one 32-bit add and one OR. In the momentum totals the exit's sum
``E + q``, the peak compare and the exit's price test run side by side in
stage 10, and the price test only selects the sum.

The RAM, this forwarding and the write register form the episode store
(``vq_pattern_store``). It holds one word of ``WIDTH`` bits per episode,
and the caller casts its totals or fired bits to and from that width. Its
stages are counted from its read, which is stage 8 for the totals and stage
12 for the fired bits. Each of the four instances (``u_totals`` and
``u_fired`` in both totals pipelines) contains its RAM as ``u_ram``.

=================  ===  ==============================================================
Port               Dir  Description
=================  ===  ==============================================================
``read_i``         in   read enable, in the read stage
``read_id_i``      in   episode ``{set, way, side}`` in the read stage
``next_id_i``      in   episode of the same access one stage later
``update_id_i``    in   episode of the same access two stages after its read
``write_i``        in   the update writes its word back
``word_i``         in   the word after the update
``word_o``         out  the word before the update, with every write ahead of it
``written_o``      out  the word being written, one stage after the update
=================  ===  ==============================================================

Update
------

Stage 7 closes the loop of the control word in one cycle. An opening event
(a trade, or a drive in the momentum table) takes the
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

An opening event on an open episode whose age ``C - S`` exceeds ``W`` is
late. A late trade restarts its episode. A late drive changes nothing and
passes no access to the totals (parameter ``LATE_RESTART`` clear), so the
episode ends at its deadline, at most two windows after its start.

A counted event (a pull, or an exit in the momentum table) looks up the
pair's way and the episode of the opposite side. A pull is counted when that
episode is open and the withdrawn quantity is not zero, and changes only the
totals. An exit on an open episode goes on to the momentum totals, which
decide whether it is counted. A read selects the way and side of its
command data. A scrub clears every episode that is not open. The access,
with the episode's address and its view, goes on to the totals.

Momentum table
--------------

Stage 0 marks every accepted add and replace of a symbol that is neither
suspect nor quarantined as a candidate drive, and stage 1 keeps it as a drive
when its side had a best before the event and its price is better (bid
above, ask below). The drive's direction ``u`` is its side. The best of the
drive's side is ``R`` and the other side's best is ``Rx``, both from the
slot's best prices before the event. An accepted execute of such a symbol is
an exit of direction ``u``, the side opposite its own. Stage 1 also forms
the exit limit from the order's stored price ``P``, ``P - IGN_TICKS`` for an
exit on the ask (up) and ``P + IGN_TICKS`` for one on the bid (down), with a
33rd bit that marks a limit below zero or above 2^32 - 1.

==============  ====================================================================
Access          Totals update in stage 10
==============  ====================================================================
restart         ``R``, ``Rx`` (zero without an exit side best) and ``Rv`` of the
                drive, ``K`` the drive price, ``V = 1``, ``E = 0``, fired bit clear
extend          ``V = min(V + 1, 65535)``, and ``K`` the drive price when it is
                further in direction ``u``
exit            counted when ``Rv`` is set and the limit is in range and at least
                ``Rx`` (up) or at most ``Rx`` (down). A counted exit sets
                ``E = min(E + q, 2^32 - 1)``. An uncounted exit changes nothing.
==============  ====================================================================

After a counted exit the class is tested on the totals after the update:
``V >= IGN_DRIVES`` and ``E >= IGN_MIN`` in stage 11, and the move
(``K - R`` up, ``R - K`` down, formed in stage 11) at least ``IGN_TICKS`` in
stage 12. A borrow in the move fails the test. In stage 14 a counted exit
that passes, with the class enabled and its fired bit clear, raises
momentum and sets the fired bit. A disabled class is not tested and its
fired bit stays.

A read of table 11 (index the set, data bits 1:0 the way and bit 8 the
direction) answers zero for a closed episode, else:

=========  ===========================================
Bits       Field
=========  ===========================================
0          open
1          fired
2          ``Rv``
7:4        ``g``
31:16      participant
47:32      symbol
63:48      ``V``
95:64      ``R``
127:96     ``Rx``, zero when ``Rv`` is clear
159:128    ``K``
191:160    ``E``
223:192    ``C - S``
255:224    ``D - C``
=========  ===========================================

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
without an accepted add, cancel, partial cancel, replace or execute and
without a read of table 10 or 11 scrubs one set, and the specification's
rates leave at least two thirds of the slots so, less a burst of the 64
messages that the message FIFOs hold. A pass over 2,048 sets
therefore ends within 4,096 slots, in which ``C`` moves at most 2^42, far
below 2^48.

Each control pipeline keeps its own copy of the clock, and the copies are
equal because they take the same steps. The symbol generations are kept
once, in the top, and advanced in stage 5 for both tables.

Generations are 4 bits. A symbol resynchronization waits until the scrubber
has finished a pass that started after the previous one, so an episode of
an old generation is cleared before its generation can come round again.

Scrubber, sweep and resynchronization wait
------------------------------------------

The scrubber takes the sets in turn and visits the same set of both tables
in one slot. Its visit is an access like any other, through the same
forwarding. It clears every episode that is not open in every way, whether
or not the way is free, so a way kept busy by one open episode never keeps
the stale times of its other one. It changes no outcome. Since every idle
slot scrubs, a pass ends within ``PAT_SETS`` idle slots after it starts.
Slots that carry an add which is not a drive, or an event of a suspect
symbol, may scrub as well.

After a core reset the sweep writes zero to every control word of both
tables, one set a
cycle (2,048 cycles at full size, 64 reduced), and ``init_done_o`` rises
after it. A zero control word has every episode closed. The totals and fired
RAMs are not swept. An episode's totals and fired bits are written by the
event that opens it before anything reads them, and a read of a closed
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
                                                   in both tables
an execute that is a trade and an exit, or a       both tables are updated in the same slot, each
replace that is a pull and a drive                 as if the other did not exist
=================================================  ==================================================

Latency and synthesis
---------------------

The tracker's internal latency is 15 cycles with both tables, the same as
``PDIR_LATENCY + SKETCH_LATENCY``, so the alert engine needs no delay. The
momentum test takes stages 11 to 13 beside the spoof test, and the merge of
the two results adds no stage. The unit is synthesized alone at full size at
the slow corner by ``make synth-vq_pattern``, with the figures below.

=================================  ====================================
Figure                             Full size, slow corner
=================================  ====================================
cells                              227,818
registers                          36,574
area                               564,640 um2, of which 531,114 um2 in
                                   2,316 register-file macros
worst slack at 1,739 ps            100.2 ps, register to register
slack by synthesis's estimate of   44 ps
the layout
=================================  ====================================

The latest register-to-register path runs from the clock step of stage 3
into the lower part of the tracker clock. The estimate of the layout is
worst from the clock step through a view's subtract and the select into
``in_word_q``, in both tables, and next on the deadline ``C + W`` of
stage 5.

Five paths were changed after synthesis showed them. The final adds of the
spoof margin have their carries from a prefix network (``vq_prefix_adder``),
because synthesis built them as ripple chains that missed the period by
0.7 ps. The epoch strobe, the load strobe and the pending configuration are
registered before they select the slot's configuration, because in the
whole ``vq_top`` the book's epoch output reached every configuration bit
through an unbuffered fan-out and missed by 156.4 ps. The selection
therefore belongs to stage 1, and its outcome is unchanged. The copies of a
control word in flight take the write stage's word already moved on to the
next clock, and the set compare selects after the subtracts. With the
compare ahead of them, its fan-out and a subtract made the longest path of
the tracker with both tables (56.1 ps). The subtracts and adds of the views
are split at bit 16, because synthesis built each as one ripple chain of 31
or 32 full adders, and the estimate of the layout missed the period by
35.2 ps on the way's later deadline less the next step in a copy, and by
27.6 ps on ``C - S`` of the word read. The word of stage 7 is registered
after its select, because in the layout of the whole reduced ``vq_top`` the
path from the same-set flag through that fan-out into the access register
was one of the two worst. With both changes the estimate went from -35 ps to
44 ps, and the register-to-register slack from 98.4 ps to 100.2 ps (``make
synth-vq_pattern``).

The reduced build of the unit alone, with both tables, passes ``make pnr
PNR_TOP=vq_pattern`` at both corners with the layout configuration and
constraints of the chapter Synthesis and layout, which gives the results.
That layout was made on the RTL before the split subtracts of the views and
the registered word of stage 7, and has not been repeated on the present RTL.

Assertions
----------

The assertions of ``vq_pattern_pairs`` hold in both instances.

================================  =============================================================
Assertion                         Checks
================================  =============================================================
``a_pattern_result_aligned``      ``result_o`` carries the kind, port and index of the slot 15
                                  cycles before
``a_pattern_one_kind``            one event raises classes of one kind at most
``a_pattern_idle_unscrubbed``     every idle slot after the sweep scrubs
``a_pattern_scrub_bound``         a scrubber pass ends within ``PAT_SETS`` idle slots
``a_pairs_one_pair_per_set``      no two held ways of a set have the same pair after an update
``a_pairs_one_own``               at most one own way is found
``a_pairs_closed_counted``        a counted event is never passed on for a closed episode
``a_totals_read_closed``          a read of a closed spoofing episode returns zero
``a_momentum_read_closed``        a read of a closed momentum episode returns zero
``a_momentum_counted_closed``     an exit is never counted on a closed episode
``a_momentum_raised_on_exit``     momentum is raised only by an exit on an open episode
``a_pairs_req_in_init``           no access and no write while the sweep runs
``a_events_open_and_count``       no event is both an opening and a counted event of one table
``a_pattern_outputs_known``       outputs are never unknown outside reset
================================  =============================================================

Verification
------------

The unit testbench (``dv/unit/pattern``) and the bounded proof
(``dv/formal/pattern``) share one checker, ``vq_pattern_check``. It holds a
reference written from the interface specification, sections Spoofing and
layering and Momentum ignition, that applies one slot at a time to both
tables with exact 64-bit times, and compares the tracker with it at its
outputs and at every write of its six RAMs.

=====================  ==================================================================
Assertion              Checks
=====================  ==================================================================
``a_result``           ``result_o`` equals the reference's result of the slot ``ALIGN``
                       cycles before
``a_resp``             each pattern table response equals the reference's, in order
``a_resp_due``         each response comes within ``ALIGN`` cycles of its read
``a_eviction``         eviction pulses of each table match the reference's evictions, at
                       most ``ALIGN`` cycles late
``a_control``          every control word written in stage 8 against the reference's set
                       after the writing slot: an episode open in the reference is stored
                       with its tag, ``g``, ``S``, ``L - S`` (spoofing table only) and
                       ``D`` exactly, and one closed in the reference reads closed by its
                       opened bit, generation or deadline
``a_totals``           the totals written in stage 11 of an episode open in the reference
``a_fired``            the fired bits written in stage 15 of an episode open in the
                       reference
``a_scrub_bound``      in any ``PAT_SETS`` idle slots every set of both tables is written,
                       counted at the control write (testbench only)
``a_resync_bound``     ``resync_ready_o`` rises within ``2 x PAT_SETS`` idle slots of a
                       symbol resynchronization (testbench only)
=====================  ==================================================================

The momentum table has its own ``a_momentum_eviction``, ``a_momentum_control``,
``a_momentum_totals`` and ``a_momentum_fired``. A slot is idle as the
interface specification defines it for the scrubber.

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
                                   and layer distances, then momentum: an ignition in each
                                   direction, spread-narrowing quotes and an exit side
                                   without a best, a ramp past one window from its start and
                                   a drive after the deadline, five pairs of one set with a
                                   spoofing episode beside four drives and back-to-back
                                   drives, replaces and exits, and a way held open over
                                   many scrubber passes with a closed episode beside it,
                                   and a replace pull and drive whose second book operation
                                   leaves the symbol suspect, each also against hand-worked
                                   counts
random, seeds 2 and 3              60,000 slots over three sets, then 15,000 over two
random, seed 4                     the same with two sets throughout
reset, seed 5                      a core reset in mid-traffic and an event in the first
                                   slot after the sweep
reset, seeds 6, 7 and 11           the same with the tracker's registers starting random
=================================  ==========================================================

The proof (``make formal-pattern``) runs on two sets of four ways over four
participants and four symbols. Prices lie around fixed best prices,
quantities are 1 to 7, stream time steps by 0, 1, 3 or 2^30 + 1 ns at a
message, the pattern and ignition windows are both 3 or 6 ns at every slot,
the ignition distance is 1 tick and both the fewest drives and the smallest
exit quantity are 2, each class enable is free, reads go to either table,
and the merge leaves an empty slot behind every replace. At most three messages or resyncs follow
the sweep, and reads may come in any slot. The first slot after the sweep
arrives in cycle 3.

========  =====  ===========================================================  ==========  ======
Task      Depth  Checked                                                      Time        Result
========  =====  ===========================================================  ==========  ======
prove     20     results of the first two slots after the sweep, reads and    7 min 22 s  pass
                 evictions of both tables up to the slot after them
write     15     spoofing control words written by the first four slots       8 min 2 s   pass
                 after the sweep, totals written by the first
momentum  15     momentum control words written by the first four slots       8 min 2 s   pass
                 after the sweep, totals written by the first
cover     22     five back-to-back messages into one set, an eviction in      6 min 6 s   pass
                 each table, every class, an open read
========  =====  ===========================================================  ==========  ======

The times were taken with two tasks running side by side on a shared
machine. ``make formal-pattern`` runs the four at once and takes about
8 minutes. The proof is bounded and says nothing about longer traces. Each
further slot makes a write task about fifteen times harder: on the spoofing
table alone, the check of the fifth slot after the sweep did not finish
within four minutes, with every stream-time step and window allowed or with
steps of 0 and 1 ns and the shorter window alone, and both tables in one
task did not finish the fourth slot in ten minutes. With five events
allowed, bitwuzla through smtbmc checked the fourth slot's words in under
three minutes of solving, but not the fifth slot's within seven. Checking
each control word against one reference step from the words written before
it, with the views of every word in the pipeline asserted as lemmas, did not
finish the fifth slot either, with bitwuzla, yices or abc. Five back-to-back events
into one set, which take in every forwarding distance and a read of a word
written by an event, are therefore reached by the cover task and checked in
simulation, not by the proof.
