Heavy-hitter tracker
====================

The heavy-hitter tracker (``vq_heavy``) keeps exact windowed counts for up to
256 sketch keys (32 reduced). It taps the sketch engine's output beside the
alert engine, has no slot output, and is off the alert path. Keys enter by
space-saving promotion from the pair estimates of the sketch. A key that
enters inherits its estimate in its rank for one window, so it is not evicted
by the next key that comes along, and only its exact count is reported.

Registers hold only what the choice of a victim needs in every cycle: the
occupied bit, key and rank of each slot, with the count of the current pane
and the panes since promotion. The counts of the earlier panes sit in a RAM.
Because a pane advance cannot reach 256 RAM words at once, ranks age in the
background, and the rule below states exactly when, so that a reference model
can follow the tracker event by event.

Slot values
-----------

At the tracker's pane ``N`` an occupied slot has the following values.

* The exact count ``W`` is the number of counted events of its key since its
  promotion, the promoting event included, whose pane lies in ``N - 15`` to
  ``N``.
* The age ``A`` is ``N - P``, where ``P`` is the pane of the promoting event.
* The estimate ``E`` is the ``pair_estimate`` of the promoting event.
* The rank ``R`` is a stored value. It is set from ``W`` by the promotion and
  by re-ranks, and otherwise moves only with the slot's own hits and with
  jumps of 16 panes or more. Between re-ranks it therefore keeps the counts
  of panes that have left the window and the inherited estimate of a slot
  that is no longer young.

The bonus of a slot is ``E - 1`` while ``A < 16`` and 0 after that. All
values are 32 bits and wrap.

Rule
----

The tracker takes every slot from the sketch engine in order. A slot is
counted under the rule of the participant directory. Its key is built as in
the sketch engine, with the key mode of the active configuration after an
epoch slot has loaded it. The tracker's pane ``N`` is 0 after reset and takes
the pane of every event or command slot, which moves it by at most 16 a slot.
Counted events are numbered from 0 after reset. ``D`` is 4 at full size and
3 reduced, the number of radix-4 levels over the slots.

Each slot is applied in these steps.

#. Snapshot. For a counted slot, the occupied bit and ``R`` of every slot
   (``R`` taken as 0 for a free slot) are recorded as the state this event
   found, before any of the steps below.
#. Ageing. When the slot moves ``N`` forward, the panes it passes leave the
   window of every slot and ``A`` grows by the step. When the step is 16, every
   ``R`` becomes 0. A smaller step changes no ``R``.
#. Key mode. An epoch slot whose pending key mode differs from the active one
   frees every slot.
#. Re-rank. For counted event ``n`` with ``n >= 8``, slot
   ``q = (n - 8) mod 256`` (``mod 32`` reduced) is re-ranked to
   ``R = W + bonus``, with ``W`` as it stands before this event's count, when
   all of the following hold, and is left unchanged otherwise:

   a. ``N`` after step 2 of this event equals ``N`` after step 2 of counted
      event ``n - 8``, so no slot in between and not this slot moved the pane
   b. none of the counted events ``n - 8`` to ``n - 1`` promoted a key into
      ``q``
   c. ``q`` is occupied after step 3

#. Count. For a counted slot:

   a. The candidate is the slot with the smallest ``{occupied, R}`` in the
      snapshot recorded by the counted event ``D`` counted events earlier,
      the lowest slot on a tie, so free slots come first. For the first ``D``
      counted events after reset the snapshot is the empty tracker, whose
      candidate is free slot 0.
   b. If an occupied slot holds the key, its count grows by one in pane
      ``N`` and its ``R`` by one.
   c. Otherwise the key is promoted into the candidate when no promotion
      into the candidate was made by any of the ``D`` counted events before
      this one, and either the candidate was free in the snapshot or the
      event's ``pair_estimate`` is above its snapshot ``R`` (unsigned). The
      slot becomes occupied with the key, a count of 1 in pane ``N``,
      ``P = N``, ``E = pair_estimate`` and ``R = E``. Otherwise nothing
      changes.

#. Records. When the slot moved ``N`` forward and ``hh_stats_en_i`` was high
   with it, a record round is taken from the state after all of the steps
   above: one record for every occupied slot, with the slot number, key,
   ``W`` and ``N``. A round that was still being offered ends (see Records).

Hits and promotions take effect for the next slot, so a key promoted by one
event is found by the next event of that key. Table reads, empty slots and
uncounted events neither take snapshots nor advance the numbering of counted
events, but an uncounted slot that moves the pane still voids the re-ranks
of condition 4a.

The re-ranks form a sweep over the slots in order, one slot per counted
event, that never stops. Every slot is re-ranked within 256 + 8 counted
events (32 + 8 reduced) of any pane advance, unless further advances or a
promotion void its re-rank, in which case the next pass takes it. A slot
that the sweep has not reached since an advance keeps its ``R``, grown by
its own hits. A multi-pane jump of 1 to 15 panes is no different from a
single advance, and a jump of 16 panes empties every window at once.

After reset the tracker clears its pane RAM, one slot a cycle (256 cycles,
32 reduced), before it raises ``init_done_o``. Slots must not arrive before
then, which the block ensures by holding the ports until every unit is
ready.

Records
-------

A round's records are offered on ``hh_valid_o`` and ``hh_rec_o`` (type
``vq_hh_rec_t``) lowest slot first, at most one a cycle, the first one no
earlier than nine cycles after the advancing slot is on ``slot_i``. A record
stays on the port until ``hh_ready_i`` takes it. The next pane advance ends
the round, whether or not it takes a round of its own, and the records that
have not reached the port by then are dropped. A record already on the port
is kept until taken. Every round therefore delivers a leading part of its
records in order, and drops the rest. Each dropped record gives one pulse of
``hh_dropped_o``, at most one a cycle, from the sixth cycle after the ending
advance is on ``slot_i``, so pulses can trail the drop.

The alert engine writes a pane record for the same advance, which can come
after the tracker offers its first record. To keep the heavy-hitter records behind the
pane record on the stream, the consumer holds ``hh_ready_i`` low until its
pane record is queued, or at once when it is dropped or pane statistics are
disabled. Records wait on the port without loss until the next advance.

Table read
----------

A ``TBL_HEAVY`` read of slot ``i`` is answered seven cycles after the command
is on ``slot_i``, with the state the slot before it left. The response holds
bit 0 occupied, 63:32 the key, 95:64 ``W`` and 127:96 ``R``. A free slot, and
an index of 256 or more (32 reduced), reads as zero.

Ports
-----

========================  ===  ==================  =============================================
Port                      Dir  Type                Description
========================  ===  ==================  =============================================
``clk_i``, ``rst_ni``     in   logic               core clock and reset
``cfg_pending_i``         in   ``vq_cfg_t``        pending configuration set (key mode)
``cfg_load_i``            in   logic               load the pending set now
``slot_i``                in   ``vq_slot_t``       ``slot_o`` of the sketch engine
``tbl_resp_o``            out  ``vq_tbl_resp_t``   ``TBL_HEAVY`` response
``init_done_o``           out  logic               the RAM initialization has finished
``hh_stats_en_i``         in   logic               heavy-hitter records enabled
``hh_valid_o``            out  logic               record valid
``hh_rec_o``              out  ``vq_hh_rec_t``     record
``hh_ready_i``            in   logic               record taken
``hh_dropped_o``          out  logic               one pulse per dropped record
========================  ===  ==================  =============================================

Every output comes from a register that drives that output and nothing
else. The whole design is timed from the unit netlists as written, and the
unit is synthesized against the load of the units that read it, so only
such a register can be sized for that load without slowing the unit's own
paths. The record handshake keeps ``hh_valid_o`` and ``hh_rec_o`` in the output
register of the record queue, and the queue's pop reads a copy of the valid
flag. The drop pulse is registered from the comparison of the drops counted
and the pulses given. ``init_done_o`` is a copy of the history's sweep flag,
and the unit's own logic reads the other. Synthesis keeps the copies apart,
and a register's own hold path counts as part of it, because the library has
no flip-flop with an enable.

Pane RAM
--------

The slot registers, the comparison tree (``vq_heavy_tree``), the pane RAMs
with their read pipeline (``vq_heavy_history``) and the record rounds
(``vq_heavy_records``) are separate modules under ``vq_heavy``.

The counts of the earlier panes sit in 16 RAMs behind ``vq_ram_1r1w``, one
per pane index, each with one word per slot. The word of slot ``s`` in RAM
``j`` holds the number of the last pane with index ``j`` in which the slot
was counted, and the count in that pane. A hit or a promotion writes the
current pane's word of its slot with the slot's current-pane count after the
event, so a hit never reads the RAM. A second RAM holds the
estimate of each slot's promotion.

A read of one slot reads all 16 RAMs at once. An entry counts toward ``W``
when its pane number is the window's pane with that index, lies before the
current pane, and is no older than the slot's promotion (its distance from
``N`` is at most the slot's age). The current pane comes from the registers.
The entries that pass are summed with one extra operand by 3:2 counters and
one carry chain. The extra operand is the bonus for a re-rank, the
current-pane count for a table read, and the advancing event's own count for
a record.

=================  =====  ==============================================
Field              Bits   Reason
=================  =====  ==============================================
pane number        32     the whole pane number, compared for equality
count              24     a pane is at most 62.5 ms, so a count stays
                          below 12.2M, as in the window bank
=================  =====  ==============================================

The RAM's read port takes, in order of priority, the re-rank of a counted
event, a table read, the next record of a round, and otherwise the scrubber,
which reads the slots in turn. Every read clears the entries whose pane has
left the window, through the write ports of the other 15 RAMs, as long as
the pane number has not moved since the read. Hit writes go only to the
current pane's RAM, so the two never meet. Clearing keeps a stale pane number
from coming round to the window again after 2^32 panes.

The panes before the current one are not written while the pane stands
still, so a record round can read them at any time until the next advance
ends it. Because a promotion leaves the old key's entries in place and only
moves the age, the records of a round stay exact when a slot is taken over
while its record waits.

Pipeline
--------

Cycles are counted from the cycle in which a slot is on ``slot_i`` (cycle 0).

=====  ==========================================================================
Cycle  Work
=====  ==========================================================================
0      key compared with every slot's key; re-rank sum of the buffer entry that
       this event will use and the slot's current-pane count
1      hit with the patch for the promotion one slot ahead, candidate from the
       comparison tree, promotion, ageing, re-rank and register updates
2      pane RAM write of the event; RAM read (re-rank, table, record or
       scrubber); record round taken on an advance
3      RAM read
4      entries checked against the window and the age, estimate less one
5      3:2 counters; clearing of stale entries
6      carry chain; re-rank result into its buffer entry, table response and
       record into an 8-entry queue, all registered
7      table response on ``tbl_resp_o``
=====  ==========================================================================

The comparison tree loads only on counted events, one radix-4 level a load,
so its output is the snapshot ``D`` counted events old. A re-rank result is
in its buffer entry from cycle 7 of its event, and the counted event that
uses it is at least eight slots later, where it is read in cycle 0, so the
buffer never waits. The current-pane count of the slot is read from its
register in the cycle before the event arrives, for both outcomes of the
slot then in cycle 0, and the hit made in that cycle is added back with it in
cycle 0. The hit of the slot one ahead is added in cycle 1, so the rank is
exact at the update. An advance or a promotion in those cycles voids the
re-rank, so hits are the only correction.

Records are read only while the queue and the reads in flight hold fewer than
eight, so a record is never read without room. An advance empties the queue
and the reads in flight, and counts them with the slots not yet read as
dropped.

Requests that meet
------------------

=================================================  ==================================================
Requests                                           Outcome
=================================================  ==================================================
a promotion and a pending re-rank of the same      the re-rank is void, and the slot keeps ``R = E``
slot
a pane advance and the re-ranks in flight          every re-rank in flight is void; the sweep goes on
a hit and the re-rank of its slot in one event     the re-rank first, then the hit adds one
a hit one slot ahead of a re-rank of its slot      counted in the re-rank's ``W``
a promotion into a slot whose record waits         the record keeps the old key and count
a record read and the advance that ends its round  the record is dropped and counted
=================================================  ==================================================

Cost
----

A slot keeps 32 bits of key, 32 of rank, 24 of current-pane count, 5 of age
and the occupied bit in registers, and a record round keeps a copy of every
key and age. The pane RAMs hold 16 x 56 bits a slot and the estimate RAM 32.
Synthesized alone at full size on the slow corner (``make synth-vq_heavy``),
the tracker meets the clock on every path, but synthesis's own estimate after
layout misses by 47 ps on the record valid into its 10 fF load. The chapter Synthesis and layout gives its cells,
registers, macros and area on the present RTL, and the results of its
layout alone at reduced size (``make pnr PNR_TOP=vq_heavy``).

At the reduced size each pane RAM is 1,792 bits, below the size at which
the RAM wrapper uses macros, so the 16 RAMs are built from 28,672 registers.

Verification
------------

The tracker test keeps a reference of the rule above with per-pane counts,
the rank of every slot as a stored value, a queue of snapshots, the list of
recent promotions and the queue of re-ranks in flight. Keys are drawn from a
space four times the slot count with a few heavy keys, so that hits,
promotions, refusals and evictions all occur. It checks every table read
(with its latency at most 8 cycles) and every record taken, and that each
round delivers a leading part of its records and the dropped pulses make up
the rest. It fails unless re-ranks were applied, voided by an advance and
voided by a promotion, and unless a jump of 16 panes occurred. The tests run
with ``make test-heavy``.

=====================================  ============================================================  ======
Test                                   Content                                                       Result
=====================================  ============================================================  ======
reduced build                          counted events back to back after advances with promotions    pass
                                       of keys with large estimates, a jump of 3 panes before the
                                       sweep comes round, jumps of 5 and 16 panes, every slot read
                                       every 64 events; then 60,000 random slots, key-mode changes,
                                       pane advances of 1 to 16, statistics switched on and off,
                                       random ready, one key counted past 2^16, advances closer
                                       than a round, reset in mid-traffic
full build                             the same with 256 slots                                       pass
reduced build, random start state      the first run, registers starting random                      pass
=====================================  ============================================================  ======

In the reduced run 122,211 re-ranks were applied, 7,532 voided by an advance
and 777 by a promotion; in the full run 67,773, 8,341 and 198.
