Sketch engine
=============

The sketch engine (``vq_sketch``) is a count-min sketch of four rows over
participant-symbol or participant-session keys, with conservative update in
every pane. Each row is a window bank (see the window bank chapter) of 4,096
words (256 reduced) and one lane, and the four banks are accessed in
lockstep. The unit passes every slot with a fixed latency of 8 cycles and
fills ``slot.pair_estimate`` for counted slots, with zero for every other
slot. With the participant directory's 7 cycles, the two units together
take 15 of the 16 cycles that the latency budget gives them. A slot is
counted under the same rule as in the participant directory.

Key and columns
---------------

The key is ``(participant << 16) | symbol``, or ``(participant << 16) |
session`` in session keying, with the key mode of the active configuration.
Row ``r`` takes the top bits of the low 32 bits of ``key * (seed_r | 1)``.
The multiply takes two stages. The odd seed is read as 16 radix-4 Booth
digits. Digit ``j`` is formed from seed bits ``2j+1`` to ``2j-1`` and adds
the key times +1, +2, -1, -2 or nothing at weight ``4^j``. The lowest digit of
an odd seed is +1 or -1. A negative multiple is the complement of the
positive one plus one, and the ones of all 16 digits make a 17th partial
product. The first stage selects the key by key mode and the seeds of the
slot, with the pending set for an epoch slot, decodes the digits into one-hot
selects and registers the key, its complement and the selects. The second
stage forms the 17 partial products, reduces them to a sum and a carry word
with the library's carry-save reducer (``vq_carry_save``), adds the two with
the library's prefix adder (``vq_prefix_adder``) and takes the columns.

A key bit or a digit select reaches up to 32 partial product bits of a row,
and synthesis leaves such a net unbuffered. Each row therefore registers its
own copies of the key, its complement and the selects, one set for the low
and one for the high 16 bits of the product, so that no register drives more
than 16 partial product bits. The copies carry a keep attribute, because
synthesis joins equal and complementary registers. Behind the unit's inputs
there are then only the key and seed multiplexers and the digit decode.

Conservative update
-------------------

Of the four rows' current-pane counters of the key, those equal to the
smallest are incremented, and the estimate is the smallest of the four
updated running totals. Each pane is then a conservative-update sketch with
no deletions, and expiry removes whole panes, so every row's total stays at
or above the key's windowed count.

An event can meet the event ahead of it on a row word, and its decision
depends on that event's increments, which are 0 or 1. In cycle 4 each bank
gives the current-pane counter ``b_r`` as if the event ahead added nothing,
and whether the event ahead is on the same word and pane. The unit registers,
for every pair of rows, ``b_r <= b_s``, ``b_r < b_s`` and ``b_r <= b_s + 1``.
In cycle 5 row ``r`` is incremented when, for every other row ``s``, the
comparison picked by the carries holds:

==============  ==============  ====================
carry of ``r``  carry of ``s``  comparison
==============  ==============  ====================
equal           equal           ``b_r <= b_s``
1               0               ``b_r < b_s``
0               1               ``b_r <= b_s + 1``
==============  ==============  ====================

The carry of a row is its link bit and the increment of the event ahead in
that row. The decision loop is a multiplexer and an AND.

Estimate and restarts
---------------------

The reported estimate is the smallest updated total plus ``pre_restart_i``,
the count the participant directory gives with the slot. The directory gives
zero except in the 15 panes after a restart (see the participant directory
chapter). The count is passed to every bank as its bias, so it joins each
row's total in the banks' sum stage, and cycle 7 only compares the four
totals and takes the smallest, the lowest row on a tie. Table reads and
uncounted slots pass a bias of zero.

A slot with ``restart_sketch`` restarts the sketch banks alone. The unit adds
16 to a 20-bit pane offset, and the banks count in pane ``slot.pane +
offset``, so every sketch word sees a step of 16 or more at its next access
while the participant directory keeps its panes. The restart slot itself
counts in the restarted sketch. A slot with ``restart_all`` needs no action,
because its pane number is already 16 above the one before. An epoch slot
that brings new seeds or a new key mode without ``restart_sketch`` fails an
assertion. For 16 panes after a restart the accuracy target does not apply.

The pane of an access comes from event and command slots, and empty slots
keep the last one, as in the participant directory. The scrubber of each bank
runs in every slot that does not access the sketch.

Table read
----------

A ``TBL_SKETCH`` read takes the row from data bits 1:0 and the column from
bits 31:16, and accesses that column in all four banks with no increment. The
response is valid in the cycle ``slot_o`` carries the command. Bits 31:0 hold
the row's running total brought up to the command's pane, and bits 63:32 the
low 20 bits of the command slot's pane number. A column of 4,096 or more (256
reduced), or a read during the initialization sweep, returns zero.

Pipeline
--------

=====  =========================================================================
Cycle  Work
=====  =========================================================================
0      key and seeds of the slot, seed digits decoded, key and selects
       registered for each row and half of the product
1      partial products reduced to two words and added, columns, pane plus
       offset, bank requests
2-3    bank reads
4      bases and links, comparisons of every row pair for both carries
5      decision, bank update with the pre-restart count as bias
6      bank running totals
7      smallest total
8      ``slot_o`` and table response
=====  =========================================================================

Ports
-----

========================  ===  ======================================================
Port                      Dir  Description
========================  ===  ======================================================
``clk_i``, ``rst_ni``     in   core clock and reset
``cfg_pending_i``         in   pending configuration set (seeds, key mode)
``cfg_load_i``            in   load the pending set now
``slot_i``                in   slot from the participant directory
``slot_o``                out  ``slot_i`` 8 cycles later, with ``pair_estimate``
``tbl_resp_o``            out  ``TBL_SKETCH`` response, with the command on ``slot_o``
``init_done_o``           out  sweep of the four banks finished
``pre_restart_i``         in   ``pre_restart_o`` of the participant directory, with
                               ``slot_i``
========================  ===  ======================================================

Every output is driven straight from a register, because a gate behind the
last register is sized by the unit's own synthesis for the load of the unit
alone. Each of these registers drives only its output, and where the unit's
own logic needs the same value it reads a copy of its own. The registers of
``slot_o``, of the table response and of ``init_done_o`` are read by nothing
else in the unit. ``init_done_o`` is registered a cycle after the last of the
four banks finishes its sweep.

The slot travels to ``slot_o`` through a delay line without a reset, as in the
participant directory. A valid bit with a reset runs beside each stage, and
the reset ``slot_o`` register loads an empty slot (all fields zero) from a
stage that no slot has reached since reset, so a short core reset or one held
with the clock stopped passes no stale slot on.

Requests that meet
------------------

=================================================  ==================================================
Requests                                           Outcome
=================================================  ==================================================
two events of one key in consecutive slots         the second is decided on the first's increments
two events of different keys on one row word in    the same, on that row
consecutive slots
an event and the expiry of its pane in one row     the expiry is applied first
word
=================================================  ==================================================

Verification
------------

The sketch test keeps a bit-exact reference with the specified hash, per-pane
conservative update and the restart upper bound, empties its sketch at a
restart instead of moving an offset, and compares every slot and table
response. It also keeps the exact windowed count of every pair in both
keyings and checks that no estimate falls below it. The tests run with
``make test-sketch``.

=====================================  ================================================================  ======
Test                                   Content                                                           Result
=====================================  ================================================================  ======
reduced build, 120,000 slots           one key back to back across a pane advance, two keys sharing      pass
                                       one row word, a seed whose low bit changes a column, seed and
                                       key-mode switches in mid-stream, window restarts, table reads,
                                       empty slots with a wrong pane, reset in mid-traffic, only
                                       empty slots out between the release of reset and the first
                                       slot after it
                                       seeds and keys at the corners of the multiply (every digit
                                       negative, none, alternating, top key bits set), each read back
                                       at its column in every row
full build                             the same at 4,096 columns                                         pass
reduced build, random start state      the first run, registers starting random                          pass
=====================================  ================================================================  ======

No estimate was below the exact count. Outside the 16 panes after a restart,
99.99% of estimates (reduced) and 100% (full) were within ``e / width`` of
the window total of the exact count, on the test's traffic of 8 hot pairs
among uniform random ones.

Synthesis
---------

The unit was synthesized alone at full size on the slow corner with the
project's constraints (``make synth-vq_sketch``), and the chapter Synthesis
and layout gives its figures on the present RTL. Every path meets the clock,
those from the unit's inputs under its input budget of 30% of the period
included. Synthesis's own estimate after layout misses by 30 ps, on the
``slot_o`` register into its 120 fF load. The unit is also laid out alone at
reduced size (``make pnr PNR_TOP=vq_sketch``), with the results in that
chapter.
