Throttle controller
===================

The throttle controller (``vq_throttle``) keeps the throttle entry of every
participant and sends the commands of the throttle stream. It takes one
request per slot from the alert engine, in slot order, and updates its table
with one read-modify-write per slot. Triggers, software commands, table reads
and the sweep all go through the same pipeline, so every access to an entry
sees the result of every access before it. Commands wait in a FIFO of 16
entries in front of the stream, and the controller never stalls the slots.

Ports
-----

======================= === ===================== ================================================
Port                    Dir Type                  Description
======================= === ===================== ================================================
``clk_i``               in  logic                 core clock
``rst_ni``              in  logic                 core reset, active low
``cfg_pending_i``       in  ``vq_cfg_t``          pending configuration set
``cfg_load_i``          in  logic                 load the pending set now
``req_i``               in  ``vq_thr_req_t``      the slot's request, from a register of the alert
                                                  engine
``tbl_resp_o``          out ``vq_tbl_resp_t``     throttle table read response, valid one cycle
``init_done_o``         out logic                 initialization sweep finished
``release_ready_o``     out logic                 a release-all may be offered
``cmd_done_o``          out logic                 pulse, a command slot has passed the controller
``raise_o``             out logic                 pulse, ``THR_RAISES``
``release_o``           out logic                 pulse, ``THR_RELEASES``
``software_o``          out logic                 pulse, ``THR_SOFTWARE``
``deferred_o``          out logic                 pulse, ``THR_DEFERRED`` and its interrupt
``taken_o``             out logic                 pulse, ``THR_TAKEN``
``thr_tdata_o``         out logic [63:0]          command beat
``thr_tvalid_o``        out logic                 beat valid, low in reset and during the sweep
``thr_tlast_o``         out logic                 high with every beat
``thr_tready_i``        in  logic                 beat taken
======================= === ===================== ================================================

The unit has one parameter, ``ENTRIES`` (default ``PARTICIPANTS``), the
number of table entries. Small values serve the proof and the unit test. A
trigger of a participant at or above ``ENTRIES`` has no effect, which can
happen only below the shipped size. Every output comes straight from a
register that drives nothing else.

Pipeline
--------

Stages are counted from the cycle in which a request is on ``req_i``.
``req_i``, ``cfg_load_i`` and the throttle fields of ``cfg_pending_i`` are
registered before any logic sees them.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
1      configuration load at an epoch, kind of the slot, the sweep's entry for
       a free slot, durations in microseconds selected from the configuration
       or the command
2      durations scaled to nanoseconds, ``1024 x - 16 x - 8 x`` from a
       carry-save row and a 42-bit prefix adder
3      table RAM read, lower 32 bits of ``t + D`` and ``t + H``
4      upper 32 bits of the sums
5      RAM word, compares of the upper and lower halves of every time that can
       stand in the slot's entry
6      whole compares, nearest slot ahead on the same entry
7      decision: the entry before the slot, its level change or resend, room in
       the queue, deferral, generation and passes
8      times of the entry selected, command into the queue, counter pulses,
       read response formed
9      RAM write, command into the store, ``tbl_resp_o`` and ``cmd_done_o``
10     first beat of the command on the stream when the queue was empty
=====  ==========================================================================

The counter pulses are on their ports in stage 8. The throttle latency of the
controller is therefore 10 cycles from ``req_i`` to the first beat, and the
alert engine's mask stage and the core ahead of it take the rest of the
budget.

Table
-----

The table is one RAM of ``ENTRIES`` words behind ``vq_ram_1r1w``, read in
stage 3 with two cycles of read latency and written in stage 9.

===========  =====  ========================================================
Field        Bits   Contents
===========  =====  ========================================================
level        2      stored level, which reads as 0 once ``T_end <= t``
classes      8      trigger mask of the last raise
deferred     1      a level change or refresh resend found no room
generation   1      release-all generation of the last write
``T_end``    64     end of the throttle in stream time, ns
``T_hold``   64     end of the hold-off in stream time, ns
===========  =====  ========================================================

The 140-bit word takes three columns of 64 x 64 register-file tiles, 192
tiles at full size and 12 at reduced size. Times are full 64-bit sums and
never wrap, so a jump of stream time after a long silence compares
correctly. Durations take the full 32 bits of microseconds, which is more
than 71 minutes.

Times and forwarding
--------------------

A slot reads the RAM in stage 3 and the six slots ahead of it have not yet
written, so the decision forwards from each of those distances. The entry's
level, classes, deferred bit and generation are forwarded as values. The two
times are not, because a 64-bit compare does not fit in the decision cycle
together with the selection of the slot ahead.

Instead each forwarded entry names its times by a tag. A tag bit stands for
the new ``T_end`` (or ``T_hold``) computed by the slot itself, by one of the
six slots ahead, or for the time read from the RAM, and no bit set stands for
zero. Every new time is a request-only value, ``t + D``, ``t + H``, ``t +
duration``, ``t + guard`` or ``t``, ready in stage 5. In stages 5 and 6 each
slot compares its own stream time and new end against the new times of the
six slots ahead and against the RAM word, and the decision selects the
compare results by tag. The loop through the slot ahead therefore carries
only tags and small fields. The later of two ends is a tag choice made with
the compare of the new end against the entry's end, and the 64-bit times are
selected by tag in stage 8, off the loop.

A tag that a slot ahead passes on is shifted by its distance. A bit that
moves past six stands for a slot that has written the RAM by this slot's
read, and becomes the RAM bit, since every slot on the entry in between
wrote the same time.

The forwarding source is found in stage 6 as the nearest slot ahead with the
same entry, from the rows of stages 7 to 12.

Decision
--------

The decision applies the rows of the specification's level table to a
trigger, sets the entry of a software set, and makes the sweep's release or
resend at a visit. A table read changes nothing and returns the entry as it
reads at the slot. An entry whose generation differs from the current one
reads as cleared.

A level change (raise, release or set) or a resend asks the queue for room.
With room the command is queued and the deferred bit cleared. Without it a
level change is applied all the same, sets the deferred bit and pulses
``deferred_o``, a resend of a deferred entry leaves it as it was, and a resend
of the refresh pass sets the bit without a pulse. Every entry slot writes its
entry back, unchanged or not.

Sweep
-----

Every free slot visits the next entry, from participant 0 upwards, once the
startup commands are queued. A slot is free when it carries no trigger and
no throttle command or table read of table 12. Empty slots and the commands
of other units are free. A disabled trigger and a set out of range are not
free.

A pass is ``ENTRIES`` visits. It takes ``ENTRIES / f`` slots when a share
``f`` of slots is free, so at a share of 32 % a pass takes 12,800 slots at
full size and 800 at reduced size. A release therefore comes within one pass
of free slots after the first free slot whose stream time reaches the end.

A refresh starts a count of ``ENTRIES`` visits, and every visit inside it
resends an entry above level 0. A release-all starts its own count in its
decision, whether or not its command finds room. ``release_ready_o`` is high
while that count is zero and no release-all waits at the head of the line.

Release-all and generation
--------------------------

A release-all flips the one-bit generation in its decision, so every entry
written before it reads as cleared from the next slot on. Visits rewrite the
old entries as cleared with the new generation. The control unit offers a
release-all only while ``release_ready_o`` is high, and a release-all lowers
it in the cycle of its own ``cmd_done_o``. It stays low until the release-all
has entered the FIFO and a whole pass of visits has followed its decision.

The one-bit generation is safe because the flip happens in the decision and
not when the command enters the FIFO. The pass that the second release-all
waits for starts at the first one's flip, so by the time the generation can
flip back every entry has been rewritten with the current generation, and a
stale entry can never match it again. A release-all that waits behind a full
FIFO only delays the next one further. The release-all that follows reset
flips nothing and enters before ``init_done_o`` rises, so it holds no later
one.

Queue
-----

The queue holds 16 commands, counted by credits from the decision on, so a
command on its way into the store already holds its place. A beat taken in
the decision's own cycle frees its credit in the next cycle. The store is a
ring of 48-bit commands with one-hot write and read positions, and the
output register holds the beat at the head with its sequence number, which
counts from 0 after reset as beats leave the store. Up to three commands
enter in one cycle, in this order: a waiting release-all, a waiting caps
command and the slot's own level command.

Release-all and caps commands never go into the store out of turn. A slot's
release-all or caps command (from a refresh, or from a configuration load
that changes a cap) sets a waiting flag of its kind. In every cycle a
waiting release-all enters if there is room, then a waiting caps command.
While either flag is set after these, every level change of that cycle is
deferred.

A caps command carries the caps of the slot in the decision stage when it
enters, so a caps command that waited carries the caps in force. A caps
command that finds the flag already set adds nothing. A second release-all
cannot find its flag set, because ``release_ready_o`` stays low while one
waits, and an assertion checks this.

Reset
-----

A core reset clears the queue, the sequence number, the generation and the
passes. The initialization sweep writes every entry as cleared, one per
cycle. Both waiting flags are set by the reset, so the startup release-all
and caps enter the store in the first cycle after the sweep. ``init_done_o``
rises two cycles later, and ``thr_tvalid_o`` one cycle after it. The caps
are those of the active configuration when they enter the store, so a load
during the sweep merges into them. The control unit holds every table
command until the initialization sweep of the whole core has ended, so only
empty slots reach the controller before ``init_done_o``, which an assertion
checks.

Assertions
----------

===============================  ===========================================================
Assertion                        Checks
===============================  ===========================================================
``a_queue_hold``                 ``thr_tvalid_o`` and ``thr_tdata_o`` held until taken
``a_queue_seq_next``             each beat taken numbered one above the previous one, the
                                 first after reset 0
``a_queue_no_overflow``          the store never holds more than 16 commands
``a_queue_no_underflow``         a beat leaves the store only when it holds one
``a_queue_credits``              credits equal the commands on their way, in the store and
                                 in the output register
``a_queue_push_room``            a level command is queued only with room
``a_queue_room_blocked``         no room for a level change while a release-all or caps
                                 command waits
``a_queue_release_single``       no release-all reaches the queue while another waits
``a_queue_valid_started``        no beat before the startup commands are queued
``a_table_deferred_rule``        a level change is queued exactly when there is room, and
                                 deferred otherwise
``a_throttle_slot_before_init``  only empty slots before the controller is ready
``a_table_source_onehot``        one forwarding source at most
``a_table_end_tag_onehot``       one time named by each tag
``a_times_sum``                  the new times equal ``t + 1000 x``
``a_compare_ram_end``            the compare trees against ``<=`` and ``<``
===============================  ===========================================================

Verification
------------

The proof ``make formal-throttle`` runs SymbiYosys on a table of 4 entries
against a reference that applies each slot in slot order to a plain array,
with release-all clearing every entry at once. It checks every decision and
command, the counter pulses, every RAM write, every read response and
``cmd_done_o``, ``release_ready_o``, the durations handed to the sums, that
every level change is queued or deferred, and the stream's hold and sequence
numbers. A reference queue of its own, with one waiting flag for each of
release-all and caps, gives the room of every decision, the start of the
controller and the command of every beat on the stream. Requests are free
after ``init_done_o``, except that a release-all is offered only as the
control unit does. The first slot arrives in cycle 7 and is decided in
cycle 14.

=========  =========================================================  =====  ========
Task       Scope                                                      Depth  Result
=========  =========================================================  =====  ========
prove      command FIFO of 4, stream time free in its low 16 bits     22     pass
           above a free base, durations of up to 63 us
wide       command FIFO of 16, every bit of stream time and           18     pass
           durations free
times      ``t + 1000 x`` of the sums against the product              6      proved
compare    compare trees against word compares                         4      proved
cover      each forwarding distance, deferral, head-of-line wait,      22     all 16
           resend, climb to level 3, release, read after a trigger,          reached
           rewrite after a release-all, a refresh merged into a
           waiting caps command, both commands waiting, a release-all
           held only by its wait
=========  =========================================================  =====  ========

The prove task's first slots reach every forwarding distance, the last one
decided in cycle 19. The command FIFO of 4 in the prove and cover tasks comes
from a copy of the shared package made by the task, so that deferral falls
within the depth. The times and compare tasks are proved by induction, and
the table tasks take the sums as the times module gives them.

The cover points of ``dv/cover/vq_throttle_cover.sv`` are bound into every
instance of the controller and name each row of the level table, each
command kind, deferral, each forwarding distance, the head-of-line and
release-all waits, a caps command merged into a waiting one, a release-all
held only by its wait, the refresh pass and each throttle row of Requests
that meet.

Synthesis
---------

The unit was synthesized alone at full size at the slow corner with the
project's constraints (``make synth-vq_throttle``).

=========  =========  ===========  ======  =============  ===============  ===========
Cells      Registers  Area (um2)   Macros  Slack, all     Slack, between   Estimate
                                           paths (ps)     registers (ps)   after layout
                                                                           (ps)
=========  =========  ===========  ======  =============  ===============  ===========
20,856     4,791      47,278       192     199.8          199.8            -21
=========  =========  ===========  ======  =============  ===============  ===========

The macros take 44,030 um2 of the area. The latest register-to-register path
is the scaling of a duration in stage 2. The estimate misses only on the
outputs, the latest being ``thr_tlast_o`` (a register and an inverter into
the port's stated load), as it does in most units. Its latest path between
registers runs from the initialization sweep's flag through the decision to
the credit count, with 27.9 ps to spare.

Two paths were changed after synthesis showed them. The store was first
written through a decoded pointer, whose fan-out missed the period by
255 ps, and is now written through one-hot positions. The sequence number
counted up behind ``thr_tready_i`` and missed by 221 ps under the port
budget, and the next number is now held ready in a register of its own.
