Session sequencer
=================

The sequencer (``vq_sequencer``) applies the sequence rules of the 64
sessions, keeps the session-symbol map and the quarantine vector, makes the
time skew check, and keeps stream time and the pane number. It marks the
epoch slot of a pending commit and loads its own active configuration. It is
a core unit with the common ports and a fixed latency of 4 cycles: the slot
on ``slot_i`` in one cycle is on ``slot_o`` four cycles later, with its cause,
``gap``, ``quarantined``, ``pane``, ``pane_step``, ``stream_time``, ``epoch``,
``restart_all`` and ``restart_sketch`` filled. Every slot, empty ones
included, leaves with the pane number and stream time after it.

Ports
-----

=====================  ====  =================  ================================================
Port                   Dir   Type               Description
=====================  ====  =================  ================================================
``clk_i``              in    logic              core clock
``rst_ni``             in    logic              core reset, active low
``cfg_pending_i``      in    ``vq_cfg_t``       pending configuration
``cfg_load_i``         in    logic              load the pending set now
``slot_i``             in    ``vq_slot_t``      slot from the validator
``slot_o``             out   ``vq_slot_t``      slot, 4 cycles later
``tbl_resp_o``         out   ``vq_tbl_resp_t``  session table and symbol quarantine reads
``init_done_o``        out   logic              session-symbol map swept after reset
``commit_pending_i``   in    logic              a commit waits for its epoch slot
``gap_o``              out   logic              one cycle with every slot on ``slot_o`` that
                                                opened a gap
``accepted_any_o``     out   logic              a message has passed checks 1 to 10 since reset
=====================  ====  =================  ================================================

Every output comes from a register that drives that output and nothing
else. The whole design is timed from the unit netlists as written, and the
unit is synthesized against the load of the units that read it, so only
such a register can be sized for that load without slowing the unit's own
paths. ``init_done_o`` is a register of its own beside the sweep state, and
``accepted_any_o`` reads only itself, through its own hold path, which counts
as part of the register.

``cfg_pending_i`` must hold its value for 4 cycles before ``cfg_load_i`` and
before ``commit_pending_i`` rises, as the register block does. The sequencer
derives the multiples of the pending pane width in that time, and an
assertion checks it.

Pipeline
--------

=====  ====================================================================================
Stage  Work
=====  ====================================================================================
0      the slot is registered
1      session record read, bypassed from the stage 2 write; low halves of the skew limit
       under the active and the pending allowance; difference to the timestamp of the
       slot ahead
2      sequence rules and record write; skew compares; map row read; difference to the
       pane end two slots back
3      skew cause; map row write and quarantine; pane count, pane end, pane number and
       stream time; epoch and configuration load; table reads
out    output register
=====  ====================================================================================

Session records
---------------

Each session has a record of a state (unsynchronized, in sequence, gap-open)
and its expected number, 34 bits, held in registers and reset to
unsynchronized with zero. Stage 1 reads the record of the slot's session and
takes the record that stage 2 writes in the same cycle when the sessions
match, so two messages of one session can follow each other in consecutive
slots. Stage 2 applies the rules of the specification to every message whose
cause is neither ``CRC`` nor ``SESSION_RANGE``. A message below the expected
number gets ``DUPLICATE`` or ``REPLAY`` by its retransmission flag, in place
of any cause from the validator, and so does a retransmitted message to an
unsynchronized session, which then stays unsynchronized. Only type code 6 is
a heartbeat. A message of an unknown type is numbered like an event. A
session resync with an index below 64 sets the record to unsynchronized with
zero, or, when bit 32 of its command data (the start flag) is set, to in
sequence with bits 31:0 as the expected number. The stage 1 bypass carries
that record, so a message of the session in the next slot is already judged
against the start number.

Map and quarantine
------------------

The session-symbol map has a row of one bit per symbol for each session, in
a ``vq_ram_1r1w`` of 64 rows with a read latency of 1. It is swept to zero
after reset in 64 cycles, and ``init_done_o`` rises after the sweep. Stage 2
reads the row of a sequenced message or a session resync. Stage 3 takes the
row that it wrote in the previous cycle in place of the RAM's answer when the
sessions match, because that write is not yet in the RAM's answer.

In stage 3, with a message that passes checks 1 to 10 called accepted:

* an accepted event (not a heartbeat) sets its symbol's bit in the row, and
  the row is written back;
* a gap ORs the row into the quarantine vector, which includes the gap
  message's own symbol when that message is accepted;
* an accepted event of a session that is gap-open after it quarantines its
  symbol;
* a session resync of either form writes a zero row, and when its session
  was in sequence it first ORs the row into the quarantine vector;
* a symbol resync with an index below the symbol count clears the symbol's
  quarantine bit.

The quarantine vector is a register of one bit per symbol. An event slot
leaves with ``quarantined`` set when it is not a heartbeat, its symbol is
below the symbol count and that symbol is quarantined after the slot.

Time skew
---------

A message is late when its timestamp is above the slot's ``stream_time`` (the
time input sampled at the merge) plus the skew allowance, on 65 bits, so a
time input near the end of the 64-bit range does not wrap. Stage 1 adds the
low halves under the active and the pending allowance, each as two 16-bit
quarters with the upper quarter formed for both carries, and stage 2 picks
the upper quarter by the lower carry and compares by halves. The configuration carries a version bit that toggles at every load.
Stage 3 takes the pending comparison when the version has changed since stage
1, so a load applies to every slot after it at stage 3, whichever stage the
slot was in when the load came. A message that is late and has no other cause
gets ``TIME_SKEW``.

Stream time and panes
---------------------

The pane stage (``vq_seq_pane``) holds the pane end ``E`` on 65 bits, the pane
number ``N``, stream time ``T``, a phased flag, and two facts about the
previous slot: its step (0 to 15) and whether it set ``E`` from its own
timestamp. The multiples 0 to 30 of the active pane width ``P`` are held in
registers on 37 bits. No product is formed on the slot's path.

For a message at stage 3, its pane end before the message is either
``E' + s * P``, where ``E'`` is the pane end two slots back and ``s`` the
previous slot's step, or ``t' + P``, where ``t'`` is the previous slot's
timestamp. Stage 2 has taken ``d = t - E'`` and stage 1 ``dt = t - t'``, both
as carry-select subtractions that report negative, at least 2^37, or the low
37 bits. Stage 3 then counts the boundaries crossed:

* after a slot that set ``E`` from its timestamp, the number of ``i`` in 1 to
  16 with ``dt >= i * P``;
* otherwise the number of ``i`` in ``s`` to ``s + 15`` with ``d >= i * P``.

That count is the ``k`` of the specification. An accepted message sets
``E = t + P`` when the pane is unphased, leaves ``N``, and sets no step. A
count of 16 adds 16 to ``N`` and sets ``E = t + P``. A count of 1 to 15 adds it
to ``N`` and sets ``E`` to one of the 15 sums ``E + i * P`` that stage 3 forms
in parallel, picked by the last boundary flag that is set. ``T`` becomes the
larger of ``T`` and ``t``. The slot leaves with the new ``N`` and ``T`` and
its step in ``pane_step``.

Epoch and loads
---------------

``commit_pending_i`` is registered once. While it is high, the first slot
whose message advances the pane number at stage 3 is the epoch slot, and no
other slot is marked until ``commit_pending_i`` has fallen. The epoch slot's
skew check and its advance are made with the old values, because they decide
that it is the epoch. At the epoch slot, or in a cycle with ``cfg_load_i``, the
sequencer loads the pane width, skew allowance, seeds and key mode from the
pending set and the multiples of the pending width, which it keeps four
cycles behind the pending set. When the pending width differs from the active
one, the epoch slot sets ``restart_all``, adds 16 to the pane number before
the slot in place of its own count, and sets ``E = t + P`` with the new width.
When a seed or the key mode differs, it sets ``restart_sketch``.

``accepted_any_o`` rises in the cycle after the first accepted message leaves
stage 3.

Table reads
-----------

A read of ``TBL_SESSION`` returns the record as the slots before it left it:
bits 1:0 the state (0 unsynchronized, 1 in sequence, 2 gap-open) and 63:32 the
expected number. A read of ``TBL_SYMBOL`` returns bit 0, the quarantine bit;
the other fields of that table come from the order table and the book. An
index out of range reads zero. Both responses are valid in the cycle
``slot_o`` carries the command.

Decisions and findings
----------------------

The following were decided here and belong in the specification:

* a message of an unknown type that passes the CRC and session checks is
  numbered like an event;
* heartbeats never touch the map, and their slots leave with ``quarantined``
  clear, as do events whose symbol is out of range;
* a resync command with an index out of range changes nothing;
* ``cfg_pending_i`` holds its value for 4 cycles before a load or before
  ``commit_pending_i`` rises.

The protocol model (see the protocol model chapter) found two cases in which
the earlier rules left an order in the book that the exchange no longer held,
on a symbol that was neither quarantined nor suspect. The rules of the
specification now close both, with no rule for software.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Rule
   * - A session in sequence is resynchronized while a cancel is lost. Its
       row is cleared and the next message synchronizes it, so the loss is
       never a gap.
     - A resynchronization of a session in sequence quarantines its row
       before clearing it. Stage 2 notes that the record read for the
       command is in sequence, and stage 3 ORs the row, with the stage 3
       bypass, into the quarantine vector.
   * - A replay reaches a resynchronized session before any new message. It
       synchronizes the session on an old number, and its add is applied
       after the execution that ended the order.
     - A retransmitted message never synchronizes a session. Stage 2 gives
       it ``REPLAY`` and writes no record.

Copies of applied messages still in flight on the slower port when a session
is resynchronized are not retransmissions, and after a resync without the
start flag they synchronize the session in the same way and are applied a
second time. A resync with the start flag leaves the session in sequence at
the start number, so such a copy is below it and is rejected as
``DUPLICATE``. The specification requires the start flag for a session
carried on both ports.

Verification
------------

``make test-seq`` runs ``tb_seq`` on both builds and once more on the full
build from a random register state. The testbench drives slots directly and
holds a reference written from the sequence rules and the pane rule of the
specification, which forms the products and the 16 comparisons of the pane
rule directly. It checks every output slot, ``gap_o`` and every table read.
Commits are made while no slot is in flight, and commit pending falls 40
cycles after the epoch slot leaves.

========================  ======================================================================
Phase                     Content
========================  ======================================================================
rules                     every row of the rules table with events and with heartbeats,
                          duplicates and replays, the unsigned wrap of the expected number
numbered                  rejects for symbol, participant, price, quantity, unknown type and
                          time skew advance the expected number; CRC and session range do not
quarantine                a gap quarantines the row and the gap message's symbol, not another
                          session's symbols; events of a gap-open session; session and symbol
                          resyncs; reads of both tables
back to back              one session in consecutive slots through both bypasses, with gaps,
                          duplicates and resyncs between them
dual feed                 one session on both ports with a message lost on the leading port:
                          the gap opens and the lagging copies are duplicates
lose_resync               a session in sequence resynchronized after a lost message: its row is
                          quarantined, and a gap-open session's resync quarantines nothing
resync_replay             a replayed add and heartbeat after a resync are rejected as
                          ``REPLAY`` and leave the session unsynchronized
start_dual                one session on both ports, port 1 two messages behind, resynced
                          with the start flag at the next number: the copies on port 1 are
                          duplicates, every number is applied once, and the row is
                          quarantined
clear_dual                the same lag with a resync without the start flag and a start
                          number in the data: the late copy is applied a second time
start_states              start resyncs from gap-open and unsynchronized quarantine nothing;
                          then live and retransmitted messages below, at and above the
                          start number, heartbeats, a resync in sequence, start numbers 0
                          and 0xFFFFFFFF, two start resyncs in a row, an index out of range
skew                      at, and one above, the limit; a 65-bit limit
panes                     steps of 1, 2, 3, 15, 15 just below the clamp, 16 and far beyond, in
                          consecutive slots, after rephases, with earlier timestamps; 60
                          random advances; steps of 1 to 16 at the widths 62,500,000 and
                          0xFFFFFFF7, one below and at each boundary
silence                   thirty seconds without traffic, a single far-future timestamp, then
                          traffic that empties every window
epochs                    a new allowance alone, a new width, new seeds, a new key mode, epochs
                          marked once, and a rephase in the slot after a restart
random                    6,000 slots over 8 sessions and 24 symbols with gaps, duplicates,
                          replays, rejects, resyncs of both forms (start numbers within 3 of
                          the next number), reads and commits, at pane widths of 32 to 96 ns
reset                     a reset with slots in flight, then a slot in the first cycle after
                          the sweep
========================  ======================================================================

All three runs pass. Each run takes under a second in the simulator, and
the testbench also runs under Verilator.

Synthesis of ``vq_sequencer`` alone at full size (``make synth-vq_sequencer``)
meets the 1,739 ps clock at the slow corner before layout on all paths, with
138.2 ps between registers and 29.1 ps on the slot output into its 120 fF
load, and has 16 register-file macros for the map. The
chapter Synthesis and layout gives its figures on the present RTL. The low
halves of the skew
limit are added in quarters because a single 32-bit add missed the clock by
11 ps, and the differences to the pane end are carry-select subtractions
because a plain 66-bit subtraction missed it by 130 ps.
