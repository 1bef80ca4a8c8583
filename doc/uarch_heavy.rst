Heavy-hitter tracker
====================

The heavy-hitter tracker (``vq_heavy``) keeps exact windowed counts for up to
256 sketch keys (32 reduced) in registers. It taps the sketch engine's output
beside the alert engine, has no slot output, and is off the alert path. Keys
enter by space-saving promotion from the pair estimates of the sketch. A key
that enters inherits its estimate in its rank for one window, so it is not
evicted by the next key that comes along, and only its exact count is
reported.

This chapter states the rule exactly, so that a reference model can follow it
bit for bit.

Slot state
----------

Each slot holds an occupied bit, a key, and the state that gives two values
at the tracker's pane ``N``:

* the exact count ``W``: the counted events of the key since its promotion,
  the promoting event included, whose pane lies in ``N - 15`` to ``N``
* the rank ``R``: ``W + E - 1`` while ``N - P < 16``, and ``W`` after that,
  where ``P`` is the pane and ``E`` the pair estimate of the promoting event

In hardware a slot keeps a cumulative count since promotion, the cumulative
count at the start of each of the 16 panes, the start of the oldest pane of
the window, and the cumulative count plus ``E - 1`` while the estimate is
inherited. ``W`` and ``R`` are each one subtraction of registers, and a pane
advance of any size is one cycle of register loads with no adder tree. All
values are 32 bits.

Rule
----

The tracker takes every slot from the sketch engine in order. A slot is
counted under the rule of the participant directory. Its key is built as in
the sketch engine, with the key mode of the active configuration after an
epoch slot has loaded it. The tracker's pane ``N`` is 0 after reset and takes
the pane of every event or command slot, which moves it by at most 16 a
slot. Each slot is applied in these steps.

#. Snapshot. For a counted slot, the occupied bit and the rank (``R`` at the
   pane before this slot, taken as 0 for a free slot) of every slot are
   recorded as the state this event found, before any of the steps below.
#. Ageing. When the slot moves ``N`` forward, the panes it passes leave the
   window, and the inherited estimates of slots promoted 16 or more panes
   before the new ``N`` leave their ranks.
#. Key mode. An epoch slot whose pending key mode differs from the active one
   frees every slot.
#. Count. For a counted slot:

   a. The candidate is the slot with the smallest ``{occupied, R}`` in the
      snapshot recorded by the counted event ``D`` counted events earlier,
      the lowest slot on a tie, so free slots come first. ``D`` is 5 at full
      size and 4 reduced, one more than the radix-4 levels over the slots.
      For the first ``D`` counted events after reset the snapshot is the
      empty tracker, whose candidate is free slot 0.
   b. If an occupied slot holds the key, its count grows by one in pane
      ``N``.
   c. Otherwise the key is promoted into the candidate when no promotion
      into the candidate was made by any of the ``D`` counted events before
      this one, and either the candidate was free in the snapshot or the
      event's ``pair_estimate`` is above its snapshot rank (unsigned). The
      slot becomes occupied with the key, a count of 1 in pane ``N``,
      ``P = N`` and ``E = pair_estimate``. Otherwise nothing changes.

#. Records. When the slot moved ``N`` forward and ``hh_stats_en_i`` was high
   with it, a record round is taken from the state after all of the steps
   above: one record for every occupied slot, with the slot number, key,
   ``W`` and ``N``. A round that was still being offered ends (see Records).

Hits and promotions take effect for the next slot, so a key promoted by one
event is found by the next event of that key. Table reads, empty slots and
uncounted events do not advance the snapshots.

Records
-------

A round's records are offered on ``hh_valid_o`` and ``hh_rec_o`` (type
``vq_hh_rec_t``) lowest slot first, the first one four cycles after the
advancing slot is on ``slot_i``, and at most one a cycle. A record stays on
the port until ``hh_ready_i`` takes it. The next pane advance ends the round,
whether or not it takes a round of its own, and the records that have not
reached the port by then are dropped. A record already on the port is kept
until taken. Every round therefore delivers a leading part of its records in
order, and drops the rest. Each dropped record gives one pulse of
``hh_dropped_o``, at most one a cycle, from the fifth cycle after the ending
advance is on ``slot_i``, so pulses can trail the drop.

The alert engine writes a pane record for the same advance later than the
tracker offers its first record. To keep the heavy-hitter records behind the
pane record on the stream, the consumer holds ``hh_ready_i`` low until its
pane record is queued. Records wait on the port without loss until the next
advance.

Table read
----------

A ``TBL_HEAVY`` read of slot ``i`` is answered three cycles after the command
is on ``slot_i``, with the state the slot before it left. The response holds
bit 0 occupied, 63:32 the key, 95:64 ``W`` and 127:96 ``R``. A free slot, and
an index of 256 or more (32 reduced), reads as zero.

Ports
-----

========================  ===  ================  =============================================
Port                      Dir  Type              Description
========================  ===  ================  =============================================
``clk_i``, ``rst_ni``     in   logic             core clock and reset
``cfg_pending_i``         in   ``vq_cfg_t``      pending configuration set (key mode)
``cfg_load_i``            in   logic             load the pending set now
``slot_i``                in   ``vq_slot_t``     ``slot_o`` of the sketch engine
``tbl_resp_o``            out  ``vq_tbl_resp_t`` ``TBL_HEAVY`` response
``init_done_o``           out  logic             high; the tracker has no RAM to sweep
``hh_stats_en_i``         in   logic             heavy-hitter records enabled
``hh_valid_o``            out  logic             record valid
``hh_rec_o``              out  ``vq_hh_rec_t``   record
``hh_ready_i``            in   logic             record taken
``hh_dropped_o``          out  logic             one pulse per dropped record
========================  ===  ================  =============================================

Timing
------

A slot is taken in on ``slot_i``, where its key is compared with the keys of
all slots, and applied in the next cycle. The slot ahead may promote a key in
that cycle, so its promotion is patched into the comparison before it is
used. Hits, promotions, ageing and the pane starts are then one cycle of
register loads. The window counts and ranks are single subtractions from
registers, taken by the snapshot leaves, the record copy and the table read,
with the upper half of each formed for both borrows and chosen by the lower
half.

Cost
----

A slot holds 32 bits of key, 32 of count, 16 x 32 of pane starts, 32 of
oldest-pane start, 32 of rank base and 5 of inherited-estimate age, and the
record round keeps a copy of every key and count. Synthesized alone at full
size on the slow corner (``make synth-vq_heavy``), the tracker has 805,017
cells, 194,701 of them registers, and 117,207 um2. The synthesized netlist
misses the clock by 111 ps on the window-count subtraction, and synthesis's
own estimate of the layout meets it with 16 ps to spare. Layout of the unit
has not been run.

Verification
------------

The tracker test keeps a reference of this rule with per-pane counts, a
queue of snapshots and the list of recent promotions, and draws keys from a
space four times the slot count with a few heavy keys, so that hits,
promotions, refusals and evictions all occur. It checks every table read
(with its latency at most 8 cycles) and every record taken, and that each
round delivers a leading part of its records and the dropped pulses make up
the rest. The tests run with ``make test-heavy``.

=====================================  ============================================================  ======
Test                                   Content                                                       Result
=====================================  ============================================================  ======
reduced build                          60,000 random slots, key-mode changes, pane advances of       pass
                                       1 to 16, statistics switched on and off, random ready,
                                       one key counted past 2^16, advances closer than a round,
                                       reset in mid-traffic
full build                             the same with 256 slots                                       pass
reduced build, random start state      the first run, registers starting random                      pass
=====================================  ============================================================  ======
