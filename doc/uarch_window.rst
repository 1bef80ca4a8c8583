Window bank and participant directory
=====================================

Windowed counting is built on one block, the window bank (``vq_window_bank``).
A bank holds one RAM word per key. A word holds a pane tag and, for each
counter lane, 16 pane counters. Pane counter ``j`` holds the count of the
latest pane whose number is ``j`` modulo 16. The running total of a lane is
the sum of its 16 counters. The participant directory uses one bank of six
lanes, and the sketch engine uses four banks of one lane.

Every access brings its word up to the access pane ``N`` before it counts.
With ``d = (N - tag) mod 2^20``:

* ``d = 0``: the word is current.
* ``1 <= d <= 15``: the counters of the ``d`` panes after the tag (modulo 16)
  leave the window and are cleared.
* ``d >= 16``: every counter is cleared.

The tag is then set to ``N`` and the increments are added to the counter of
pane ``N``. An event that meets the expiry of its own pane's counter in one
access is therefore counted after the expiry. The running totals are formed
from the updated counters in the two cycles after the update.

The total is not stored in the word. A stored total would need the expired
counters subtracted in a one-cycle loop through the access ahead, a 32-bit
sum with a multiplexer in front, and it would cost 32 bits a lane in every
word (786K bits in the participant directory and 524K in the sketch). Window
totals equal the sum of their panes by construction.

Word and widths
---------------

===============  =======  ==============================================================
Field            Bits     Reason
===============  =======  ==============================================================
pane tag         20       low bits of the pane number, see the scrubber below
pane counter     24       a pane is at most 62.5 ms, and both ports carry at most
                          195,312,500 events a second, so one counter sees at most
                          12,207,032 events in a pane
running total    32       at most 16 full panes, 195.3M (an output, not stored)
===============  =======  ==============================================================

A participant word is 20 + 6 x 16 x 24 = 2,324 bits and a sketch row word
404 bits. Every bank RAM is above 64K bits at both sizes, so it sits behind
``vq_ram_1r1w`` with a read latency of 2.

Parameters and ports
--------------------

=============  ================  ==================================================
Parameter      Default           Meaning
=============  ================  ==================================================
``KEYS``       4,096             words
``LANES``      1                 counter lanes in a word
``TAG_W``      ``PANE_TAG_W``    tag bits
``COUNT_W``    ``PANE_COUNT_W``  pane counter bits
``SUM_W``      ``TOTAL_W``       running total bits
=============  ================  ==================================================

Cycles are counted from the cycle in which a request is on the ``req_*``
inputs (cycle 0).

==================  ===  =====  ===============================================================
Port                Dir  Cycle  Description
==================  ===  =====  ===============================================================
``req_valid_i``     in   0      an access; without it the slot goes to the scrubber
``req_key_i``       in   0      key of the access
``pane_i``          in   0      pane of the access, or of the scrubber access, low ``TAG_W`` bits
``base_o``          out  3      per lane, the current-pane counter brought up to the pane, as
                                if the access one cycle ahead added nothing
``link_o``          out  3      the access one cycle ahead is on the same key and pane, so its
                                increments add to ``base_o``
``inc_i``           in   4      per lane, 0 or 1 to add; ignored for scrubber accesses
``bias_i``          in   4      added to every lane's result total, below 2^28
``upd_valid_o``     out  5      an access (not the scrubber) has its updated counters
``upd_pane_o``      out  5      its 16 pane counters per lane after the update
``res_valid_o``     out  6      an access has its result
``res_tag_o``       out  6      its tag, the access pane
``res_total_o``     out  6      its running totals after the update
``init_done_o``     out  -      the initialization sweep has finished
==================  ===  =====  ===============================================================

Pipeline
--------

=====  =======================================================================
Cycle  Work
=====  =======================================================================
0      request, or the scrubber's next key
1      address register, RAM read, copy of the write stage, pane step from the
       access ahead
2      RAM read, copy of the write stage, key matches and expiry mask of the
       access ahead for cycle 3, current pane decoded
3      newest copy of the word, current-pane base, expiry masks
4      update: expire and count; the other 15 counters of both sources of the
       word reduced to a sum word and a carry word by 3:2 counters, one pair
       selected, then the bias and the current counter added in
5      running totals: the two words added by a prefix adder
6      write stage: RAM write, results
=====  =======================================================================

A RAM read does not see the writes of the five accesses ahead of it, so the
bank forwards from each of them. While the read is in flight, the write stage
is copied whenever it holds the same key (accesses four and five ahead). In
cycle 3 the word is taken from the update result of the access two ahead,
else the write stage (three ahead), else the copy, else the RAM. In cycle 4
the update result of the access one ahead takes precedence. The key matches
of cycle 3 are made in cycle 2, against the accesses that will then be one,
two and three stages ahead, so cycle 3 only selects.

The counter of the current pane must close its loop through ``inc_i`` in one
cycle, because the sketch decides its increments from the counters. The bank
therefore offers ``base_o`` and ``link_o`` one cycle before ``inc_i`` and
registers the base and the base plus one. In cycle 4 it forms the base plus
two from the register while ``inc_i`` settles, and selects one of the three
with the increment of the access ahead (when linked) and its own. The
sketch uses the same two outputs to compare rows for both outcomes of the
access ahead. The current counter joins the sum of the others at the last
3:2 counter, so the loop gains one counter, and the only carry chain of a
total is the one in cycle 5. A window total is below 2^28 and the bias below
the same bound, so that sum is 29 bits wide.

The 3:2 counters of cycle 4 are instances of the library reducer
``vq_carry_save``, two of 16 rows for the two sources of the word and two of
3 rows for the bias and the current counter. The sketch engine's hash
products and the alert engine's window total use the same module. The sum of cycle 5 is the
library's ``vq_prefix_adder`` at 32 bits with no carry in, which combines
generate and propagate bits over spans of 1, 2, 4, 8 and 16 bits. Only its
low 29 sum bits are used. Synthesis builds a plain sum of that width as a
ripple chain of 29 full adders, which leaves no margin for the wiring of a
layout, and it merges a sum split into two halves chosen by the lower carry
back into one chain. From the prefix network it keeps a ripple chain only
over the lower bits, as far as its own estimate of the layout allows.

When the access one ahead is on the same key, its pane is the word's tag, and
the expiry mask comes from the difference of the two panes. That difference
is a subtract over the whole tag, so it is formed in cycle 1 and registered,
and cycle 2 only decodes it. Otherwise cycle 3 compares the tag, forms the
expiry mask and picks the current-pane counter for each of the four sources
of the word (update result, write stage, copy and RAM) side by side, and the
source is selected after them. The select drives every bit of the word, so
its buffer tree is kept out of those paths. The mask itself needs no
subtract over the whole tag. The step is below 16 when
the upper 16 bits of the pane, less the borrow out of the low 4 bits, equal
those of the tag, which is an equality test against the upper pane bits or
against those less one (formed in cycle 2), and the low 4 bits of the step
then give the mask. Cycle 3 also registers, for each pane, whether its
counter enters the sum of the other 15 in cycle 4, so that cycle 4 does not
decode the current pane in front of the 3:2 counters. Cycle 2 likewise
decodes the current pane for the counter selects of cycle 3, which then start
from a register.

In cycle 4 the word is the update result of the access one ahead when that
access is on the same key, else the word of cycle 3. The 3:2 counters reduce
the other 15 counters of both words side by side, and the same-key bit then
selects one sum and carry pair. That bit drives every counter bit of the
word, so its buffer tree is kept out of the 3:2 counters. Only the updated
counters still pass the select, on their way through the expiry mask to the
registers of cycle 5.

Scrubber and initialization
---------------------------

Every cycle without a request is a scrubber access to the next key in turn,
at ``pane_i``, with no increment. It keeps every tag within reach of the pane
number, since a tag aliases once its word is 2^19 panes behind. The sequencer
advances the pane by at most 16 a slot, and at least a third of the core
slots carry no event, so one pass over 4,096 words ends within 12,800 slots,
or 204,800 panes. The unit that owns the bank gives the scrubber the pane of
its last event or command slot (see the participant directory below).

After reset the bank writes a zero word with tag 0 to every key, one a cycle,
and then raises ``init_done_o`` (4,096 cycles at full size, 256 reduced). A
zero word is correct at any tag. Requests are not accepted during the sweep.

A restart of every window (``restart_all``) needs nothing from the bank. The
sequencer makes the epoch slot's pane number 16 above the one before it,
which is a step of 16 for every word at its next access. The sketch restarts
its banks alone through a pane offset (see the sketch engine chapter).

Requests that meet
------------------

=================================================  ==================================================
Requests                                           Outcome
=================================================  ==================================================
an event and the expiry of its counter's pane in   the expiry is applied first, then the event
one access
two accesses to one word in consecutive cycles,    the later one sees the earlier one's counters
or up to five cycles apart                         and tag
an event and a scrubber access to its word         as if the scrubber access had run in the slot
                                                   before the event
=================================================  ==================================================

Participant directory
---------------------

The participant directory (``vq_pdir``) is one bank of 4,096 words (256
reduced) and six lanes in the order of ``vq_lane_e``. It passes every slot
with a fixed latency of 7 cycles and fills ``slot.counts`` with the running
totals after the event, for counted slots, and zero for every other slot.
The cycle in which a slot arrives makes the bank request and registers the
fields that the lanes need. The next three cycles form the increments: the
lifetime and the distance from the touch are subtracted in 16-bit halves
over two cycles and compared in halves in the third, which keeps every carry
chain to 16 bits. The bank's results arrive in cycle 6, and every output is
a register.

The slot itself travels through a delay line without a reset. A valid bit
with a reset runs beside each stage, and the ``slot_o`` register, which is
reset, loads an empty slot (all fields zero) from a stage that no slot has
reached since reset. A core reset shorter than the line, or one held while the
clock is stopped, therefore passes no stale slot to the units behind.

A slot is counted when it is of kind event, has cause none, is not a
heartbeat and does not carry the second book operation of a replace
(``op.second``). Its key is the message's participant. The lanes are those of
the specification, section Participant counters, with these inputs:

=============  =======================================================================
Lane           Counted when
=============  =======================================================================
messages       always
adds           add
cancels        cancel or partial cancel
executions     execute
fleeting       cancel and ``(timestamp[31:0] - slot.ot.add_time) mod 2^32 < FLEETING_NS``
away           add, ``slot.suspect`` and ``slot.quarantined`` clear, the side's best in
               ``slot.bbo_before`` valid, and ``best - price`` (bid) or ``price - best``
               (ask) above ``AWAY_TICKS``, computed on 33 bits
=============  =======================================================================

``FLEETING_NS`` and ``AWAY_TICKS`` come from the active copy, which loads
from ``cfg_pending_i`` on ``cfg_load_i`` and at an epoch slot, for that slot
and every later one.

The pane of an access is ``slot.pane`` for event and command slots. Empty
slots carry no pane, so the unit keeps the pane of the last event or command
slot, and empty slots and the scrubber use it.

The window units rely on two properties of the slot stream, which the
sequencer gives and assertions check. Every event and command slot carries
the pane number after its own message, and two such slots in a row differ by
at most 16 panes, because advances are clamped to 16 and a window restart is
a step of exactly 16. The directory and the tracker therefore take the step
between slots from the low five bits of the pane number.

A table read (``TBL_PARTICIPANT``) is an access with no increment. Its
response is valid in the cycle ``slot_o`` carries the command, with lane 0 in
bits 31:0. An index of 4,096 or more (256 reduced), or a read during the
sweep, returns zero.

Pre-restart count
~~~~~~~~~~~~~~~~~

For the sketch's upper bound after a restart, ``pre_restart_o`` gives, with
``slot_o`` of a counted slot, the participant's message-lane counters of the
panes before the latest sketch restart that are still in the event's window.
The restart pane ``R`` is the pane of the latest slot with
``restart_sketch``. The sum takes pane ``N - a`` for every age ``a`` from 1 to
15 with ``a > N - R``, from the counters after the event. ``N - R`` is kept
as a count of panes since the restart that stops at 16. It is zero from 15
panes after the restart on, and zero for slots that are not counted. The
selected counters are reduced to two words in cycle 5 by ``vq_carry_save``
and added by ``vq_prefix_adder`` in cycle 6.

========================  ===  =====================================================
Port                      Dir  Description
========================  ===  =====================================================
``clk_i``, ``rst_ni``     in   core clock and reset
``cfg_pending_i``         in   pending configuration set
``cfg_load_i``            in   load the pending set now
``slot_i``                in   slot from the book builder
``slot_o``                out  ``slot_i`` 7 cycles later, with ``counts``
``tbl_resp_o``            out  ``TBL_PARTICIPANT`` response, with the command on ``slot_o``
``init_done_o``           out  sweep finished
``pre_restart_o``         out  pre-restart message count, with ``slot_o``, to the sketch
========================  ===  =====================================================

Every output comes from a register that drives that output and nothing else.
The whole design is timed from the unit netlists as written, and the
directory is synthesized against the load of the units that read it, so only
such a register can be sized for that load without slowing the directory's
own paths. ``init_done_o`` is the exception. It is the bank's own sweep flag,
which the directory also reads, because the bank serves the sketch engine as
well and has a single flag output. The flag changes once after reset and
feeds one gate of the top level. The bank itself is not a unit of the whole
design. It lies inside the netlists of the directory and the sketch engine,
its results are read in the cycle they leave it, and it is synthesized alone
with the block's constraints.

Verification
------------

The window bank test drives a reference of every word, written with full
32-bit pane numbers and the window defined as panes ``N - 15`` to ``N``, so
that an aliased tag shows as a mismatch. Its properties are concurrent
assertions on every updated counter set, total and tag. The same checker,
with each property written as one clocked expression, is the formal proof.
The tests run with ``make test-window`` and ``make test-pdir``, the proofs
with ``make formal-window``.

=========================================  =================================================  ======
Test                                       Content                                            Result
=========================================  =================================================  ======
window bank, 16 keys, 2 lanes              event at its pane's expiry, jumps of 1, 2, 14,     pass
                                           15, 16, 17, 40 and 1,000, back-to-back and up to
                                           7 slots apart, 200,000 random slots, a word left
                                           alone for 2^20 panes, reset in mid-traffic
window bank, 4,096 keys, 6 lanes           the same at the directory's geometry               pass
longest pane                               12,207,032 events into one counter in one pane,    pass
                                           then read in its window's last pane and after it
window bank from a random start state      the first run, registers starting random           pass
participant directory, both builds         lanes, fleeting and away limits, epochs, sketch    pass
                                           restarts, table reads, empty slots with a wrong
                                           pane, reset in mid-traffic, against a reference,
                                           and only empty slots out between the release of
                                           reset and the first slot after it
participant directory, random start state  the reduced run, registers starting random         pass
formal, 4 keys                             bounded, 16 steps                                  pass
formal, 2 keys                             bounded, 15 steps                                  pass
formal cover                               expiry at word steps of 1, 15, 16 and more is      pass
                                           reached within 16 steps
=========================================  =================================================  ======

The proof uses a bank of 7-bit tags, 2-bit pane counters and 6-bit totals,
assumes no counter wraps, and lets the pane move by 0, 1, 15, 16, 17 or 40 a
cycle while it stays below 64, so no tag can alias. At 4 keys the bound
covers every result of the first five accesses after the sweep, at 2 keys of
the first six, which takes in every forwarding distance. The proof is
bounded and says nothing about longer traces.

Synthesis
---------

Both units were synthesized alone at full size at the slow corner with the
project's constraints (``make synth-vq_window_bank`` and
``make synth-vq_pdir``), the bank at its default parameters, one lane of
4,096 words. Both meet the clock. Synthesis's own estimate after layout
meets it for the bank and misses by 59 ps for the directory, on its
``init_done_o`` into its 10 fF load. The chapter Synthesis and layout gives their figures on the
present RTL. The participant directory, with its window banks, is also laid
out alone at reduced size (``make pnr PNR_TOP=vq_pdir``), and that chapter
gives the results.
