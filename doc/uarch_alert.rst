Alert engine
============

The alert engine (``vq_alert``) is the last unit of the core pipeline. It
takes every slot from the sketch engine, tests each evaluated event against
the enabled rate classes, adds the spoof, layer and momentum classes that the
pattern tracker raised at the event, applies hysteresis and the per-participant rate
limit, and builds alert records. It also builds the pane statistics records,
takes heavy-hitter records from the tracker, drives the DMA stream, and hands
the throttle controller a request for every slot. Like
every core unit it passes each slot on after a fixed latency and never stalls
the pipeline.

An evaluated event is a slot of kind event with cause none that is not a
heartbeat. It is tested with the participant's windowed counts
(``slot.counts``), the pair estimate, the symbol's suspect and quarantine
flags and the slot's stream time, as the specification describes under
Alerts.

Ports
-----

======================= === ===================== =============================================
Port                    Dir Type                  Description
======================= === ===================== =============================================
``clk_i``               in  logic                 core clock
``rst_ni``              in  logic                 core reset, active low
``cfg_pending_i``       in  ``vq_cfg_t``          pending configuration set
``cfg_load_i``          in  logic                 load the pending set now
``slot_i``              in  ``vq_slot_t``         slot from the sketch engine
``pattern_i``           in  ``vq_pat_result_t``   pattern tracker's result for the slot on ``slot_i``
``slot_o``              out ``vq_slot_t``         ``slot_i`` delayed by 9 + ``SLOT_DELAY`` cycles
``thr_req_o``           out ``vq_thr_req_t``      throttle request of the slot on ``slot_i`` 8 +
                                                  ``SLOT_DELAY`` cycles earlier
``tbl_resp_o``          out ``vq_tbl_resp_t``     alert state read response
``init_done_o``         out logic                 RAM sweep after reset finished
``time_ns_i``           in  logic [63:0]          time input, for the detection time
``pane_stats_en_i``     in  logic                 pane records enabled (``CTRL`` bit 2)
``hh_stats_en_i``       in  logic                 heavy-hitter records enabled (``CTRL`` bit 3)
``hh_valid_i``          in  logic                 heavy-hitter record valid
``hh_rec_i``            in  ``vq_hh_rec_t``       heavy-hitter record
``hh_ready_o``          out logic                 heavy-hitter record taken
``dma_tdata_o``         out logic [63:0]          record stream data
``dma_tkeep_o``         out logic [7:0]           all ones
``dma_tlast_o``         out logic                 last beat of a record
``dma_tvalid_o``        out logic                 beat valid, low in reset
``dma_tready_i``        in  logic                 beat taken
``alert_o``             out logic                 pulse, a record was queued (``ALERTS``)
``suppressed_symbol_o`` out logic                 pulse, ``SUPPRESSED_SYMBOL``
``suppressed_rate_o``   out logic                 pulse, ``SUPPRESSED_RATE``
``alert_dropped_o``     out logic                 pulse, ``ALERT_DROPPED``
``stats_dropped_o``     out logic                 pulse, ``STATS_DROPPED``
======================= === ===================== =============================================

The unit has one parameter, ``SLOT_DELAY`` (default 0), the number of
registers that ``slot_i`` passes before stage 0 (see Pattern classes).

Pipeline
--------

Stages are counted from the cycle in which a slot reaches stage 0, which is
the cycle it is on ``slot_i`` when ``SLOT_DELAY`` is 0. The slot,
``pattern_i``, ``cfg_pending_i`` and ``cfg_load_i`` are registered before any
logic sees them.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
0      inputs registered
1      state RAM and pair-bit RAM reads, search of the slots ahead for the same
       participant and the same sketch key, configuration load at an epoch,
       operands of the class tests registered
2      8 x 8 digit products, threshold compares, stream time and ``TOKEN_NS`` of
       the source event, lower 32 bits of ``t + TOKEN_NS``
3      digit products summed per count digit, RAM data registered, distance in
       stream time to the source event, ``tau - TOKEN_NS`` of the source event,
       upper 32 bits of ``t + TOKEN_NS``
4      half products, distance saturated, stored schedule time less stream
       time (lower 40 bits, and the upper 24 bits for both borrows)
5      lower 32 bits of the products with the carry into the upper 16, and the
       difference of the upper halves of each ratio test, offset and limits for
       both outcomes of the source event, lag of the stored schedule time,
       state of a source event three or more slots ahead
6      ratio compares and class tests, state of a source event two or more
       slots ahead
7      decision, with the previous slot's result forwarded and the tracker's
       raised classes added to the mask, throttle trigger mask, upper 24 bits
       of ``t + TOKEN_NS`` plus one
8      record queued in the alert FIFO with the episode's evidence, pair-bit row
       written, new schedule time, table read response formed, ``thr_req_o``
9      state RAM written, ``slot_o``, table read response, event pulses
=====  ==========================================================================

With empty FIFOs and ``dma_tready_i`` high, the first beat of an alert record
is on the stream 10 cycles after its slot is on ``slot_i``.

Class tests
-----------

The ratio classes are compared by cross-multiplication, and no divide is used.
Each 32 x 16 product is built from 8 x 8 digit products. The digits are
multiplied in stage 2, the products of each count digit with the whole factor
are summed in stage 3, and those of each half of the count in stage 4. The
48-bit product is never formed whole, because its 32-bit carry chain did not
fit in a cycle ahead of the compare. Stage 5 forms the lower 32 bits of each product and the carry into its
upper 16 bits, and for each ratio test the difference ``d`` of the two upper
halves before those carries, as the flags ``d > 1``, ``d = 1``, ``d = 0``,
``d = -1`` and ``d > -1``. Stage 6 compares the lower 32 bits and picks the
flags that the two carries call for, so the left product is greater when its
upper half is greater, or equal with a greater lower part. The cancel and order products of the count side serve both the on
and the off test of their class, so six products are formed in all. Every
operand is registered in stage 1 in a copy of its own for each product and
each half of the count, so that no register drives more than two digit
multipliers. The minimum counts and the plain thresholds are compared in
stage 2. Stage 6 gives one on result and one off result per class.

Configuration
-------------

The unit keeps one active copy of the configuration. It loads the pending set
when a slot with ``epoch`` set reaches stage 1, and in the cycle after
``cfg_load_i`` is high, when the slot that was on ``slot_i`` with the pulse is
in stage 1. That slot and every later one see the new values, and earlier
slots the old. Stage 1 takes what the later stages need (the class operands
and thresholds, the class enables, ``TOKEN_NS`` and the rate-limit tolerance)
into registers that travel with the slot.

The tolerance ``(TOKEN_DEPTH - 1) * TOKEN_NS`` is computed from the pending set
over three cycles and loaded with it. Its two factors are registered from
``cfg_pending_i`` in the same cycle as the pending set, in copies of their own
that drive only the four 8 x 8 digit products, so they always equal the
pending set's fields. The digit products are built as sums of shifted rows,
like those of the class tests. This relies on the pending set being
stable from at least three cycles before ``cfg_load_i`` or the epoch slot,
which the control block guarantees (see the control and status chapter).

Participant state and rate limit
--------------------------------

Each participant has four class bits (rate, cancel, order, fleeting) and the
schedule time ``T`` of the rate limit, 68 bits in a RAM of one word per
participant with a read latency of 2. The word is read in stage 1 and written
in stage 9. The token bucket is the virtual schedule of the specification: an
alert at stream time ``t`` is allowed when ``t + tau >= T`` with
``tau = (TOKEN_DEPTH - 1) * TOKEN_NS``, and then sets
``T = max(T, t) + TOKEN_NS``.

The decision works on the lag ``r = max(T - t, 0)`` rather than on ``T``. The
alert is allowed when ``r <= tau``, and after it the lag is ``r + TOKEN_NS``.
The lag never exceeds ``TOKEN_DEPTH * TOKEN_NS``, which is below
``2^40 - 2^32``, so 40 bits hold it. Distances in stream time are saturated at
``2^40 - 1``, which gives the exact result because any such distance empties
the lag, and every sum of a lag, a distance and ``TOKEN_NS`` then stays within
42 signed bits. The stored schedule time less stream time is floored at zero
and saturated at ``2^40 - 1`` in the same way. The pipeline carries each lag
as the signed sum before its floor at zero, and a negative value stands for
zero, so that the floor stays out of the decision loop. ``T`` itself is rebuilt as
``t + TOKEN_NS + r`` for the RAM and for table reads, with ``t + TOKEN_NS``
formed over stages 2 and 3, its carry between the two halves registered, and
the lag added in stage 8. The lag enters stage 8 floored at zero in a register
of its own. It is added to the lower 40 bits of ``t + TOKEN_NS`` by a prefix
adder, whose carry selects the upper 24 bits or their increment, which is
formed in stage 7.

Back-to-back events of one participant are forwarded. Stage 1 finds the
nearest older evaluated event of the same participant among the 8 slots ahead
(the distance from the RAM read to the RAM write). For an event two or more
slots ahead, stage 6 takes its result from the pipeline registers, and stage 5
has already chosen among those three or more slots ahead. Stage 6 applies the
event two ahead and the one chosen in stage 5 side by side and selects
afterwards, so that no multiplexer stands in front of the sums. For the event
directly ahead, whose result is decided in the same cycle that the next event
reaches stage 6, stage 5 precomputes the offset and the limits for both
outcomes of that event, and stage 7 selects with its registered result. The
decision loop is then a sum and a compare on registered values, a multiplexer
and the mask logic, and closes in one cycle.

Pair-rate state per sketch key
------------------------------

The specification's rule for the pair class is that its state bit belongs to
the sketch key, not to the participant. The key is the participant with the
symbol in symbol keying, and the participant with the session in session
keying. With one bit per participant, a second abused symbol would raise no
alert, and a quiet symbol would clear the bit of an abused one.

The pair bits are held in a RAM of ``PARTICIPANTS x SYMBOLS`` bits, of which
``PARTICIPANTS x SESSIONS`` are used in session keying. A row holds 128 keys
(64 in the reduced build) and a 12-bit tag, so the full build has 32,768 rows
and the reduced build 256. Each evaluated event reads its row in stage 1 and
writes it back in stage 8 with its bit updated. The row is forwarded from the
nearest older writer of the same row among the 7 slots ahead, and the bit from
the nearest older event of the same key.

The bits are cleared whenever the sketch restarts (``restart_sketch`` or
``restart_all`` on a slot). The restart slot advances the current tag, and a
row whose tag differs from the slot's tag reads as zero, so every bit clears
at once and the restart slot itself already sees cleared bits. Forwarding never
crosses a restart. A scrubber rewrites one row in every slot that does not use
the RAM, clearing stale rows, so a tag cannot wrap onto a live row unless
4,096 restarts fall within one scrubber pass.

Decision
--------

The steps of the specification are applied in stage 7. For each enabled rate
class whose bit is set, a passing off test clears the bit. The enabled rate
classes whose bit was clear before the event and whose on test passes, and
the pattern classes that the tracker raised (mask bits 5 to 7, spoof, layer
and momentum), form the mask. A non-zero mask is
then counted under the first of these that applies: suspect or quarantined
symbol, rate limit, full alert FIFO, or queued. The bits of the mask's rate
classes are set, and ``T`` is advanced, only when the record is queued, so a
rate-class alert that was suppressed or dropped leaves the participant's state
as an event without an alert would, and the next qualifying event raises it.
A ``TOKEN_DEPTH`` of zero allows no alert.

The suspect and quarantine flags are those after the event's own book
operations. A replace's second operation rides the empty slot behind it, so
the flag register that the decision and the trigger read is formed in stage 6
from the slot's own flags and from the suspect flag of the slot behind it
when that slot carries ``op.second``.

The pattern classes have no state bits. The tracker applies their enables and
their fired bits itself, for momentum as for spoof and layer, so the engine takes the raised bits as they come and
gates them with nothing. A pattern alert that is suppressed or dropped is
counted like any other, and the tracker does not raise it again in its
episode.

Throttle request
----------------

Every slot, empty slots and commands included, leaves a request for the
throttle controller on ``thr_req_o`` from a register loaded at stage 7, so the
controller sees the slots in order, one cycle after their decision and two
cycles before the first beat of an alert record could leave. The request carries the slot's
kind, epoch flag, participant, stream time and command, and the trigger mask.

The mask holds the rate classes whose on test passes, taken before the state
bits, and the pattern classes that the tracker raised. Both are limited to the
classes set in ``CLASS_ENABLE`` and ``THR_CLASS`` of the configuration that the
slot's decision uses, so an epoch slot is already tested with the new classes.
The mask is zero for a slot that is not an evaluated event, and for a suspect
or quarantined symbol, with the same flags that suppress its alert. It is
formed beside the decision and takes nothing from it, so the rate limit, a
full alert FIFO and the DMA stream never change it.

The pair class is left out of the mask while the sketch pads its estimate
after a restart. The sketch restarts alone at an event slot with
``restart_sketch`` set (a change of a seed or of ``KEY_MODE``), and the
participant directory then pads the pair estimate of every slot whose pane
number is below the restart slot's plus 16. The engine tracks the same window
in stage 1, in slot order: the restart slot opens it with its pane number, and
the first event whose pane number is 16 or more above that closes it. A
restart inside an open window opens a new one. The pair class may still raise
an alert in the window.

Pattern classes
---------------

The tracker (``vq_pattern``) takes its slots from the book, beside the
participant directory and the sketch, and its result is delayed inside the
tracker by a fixed ``ALIGN`` cycles. ``vq_top`` leaves ``ALIGN`` at
``PDIR_LATENCY + SKETCH_LATENCY``, so the result of a slot is on
``pattern_i`` in exactly the cycle that the same slot reaches stage 0. The
engine waits for the tracker by this alignment alone, with no handshake, and
registers ``pattern_i`` with the slot. The raised bits (spoof, layer and
momentum) travel beside the slot to stage 7 and the three evidence beats to
stage 8, so the pattern classes add no stage and the alert latency is
unchanged.

A tracker whose own latency exceeds ``PDIR_LATENCY + SKETCH_LATENCY`` sets
``ALIGN`` to that latency, and ``vq_alert`` is then instantiated with
``SLOT_DELAY`` equal to the excess. ``slot_i`` passes that many registers
before stage 0, while ``pattern_i`` is taken as it comes, so the two meet
again. Every latency of the unit (``slot_o``, the detection time, the table
response and the first beat of a record) grows by ``SLOT_DELAY``. The pane
statistics take their slot from the first of these registers, because they
need nothing from the tracker and must keep their place beside the
heavy-hitter tracker. ``cfg_load_i`` is not delayed. It is raised only before
the first accepted message after a reset, when no slot on its way through the
delay is evaluated, and a load then applies from the slot in stage 1. The
pattern tracker's latency is 15 cycles, equal to
``PDIR_LATENCY + SKETCH_LATENCY``, so ``SLOT_DELAY`` is 0 in ``vq_top``.

The alignment is checked by assertions. ``vq_alert`` asserts that the kind,
port and index of ``pattern_i`` equal those of the slot entering stage 0
whenever that slot is not empty, that raised bits come only with an event
slot of cause none, and that momentum is never raised together with spoof or
layer, because pulls raise the latter and exits the former. ``vq_top``
asserts in every cycle that the tracker's kind, port and index equal those
of the sketch's output slot, which holds while ``SLOT_DELAY`` is 0. A change
of either unit's latency that is not carried into ``ALIGN`` and
``SLOT_DELAY`` fails these assertions in the first test that runs.

Records
-------

Alert records are queued in stage 8 with the detection time, which is
``time_ns_i`` in that cycle. The record holds the 8-bit class mask in beat 0
bits 47:40 and, when the mask holds a pattern class, the episode's evidence in
beats 9 to 11. The tracker forms these three beats itself, for a spoof or
layer episode or for a momentum episode, and the engine copies
``pattern_i.evidence[0]`` to ``[2]`` into beats 9 to 11 without looking at
them. The evidence is taken only under a pattern bit of the mask, so a
rate-only record has zero in those beats whatever ``pattern_i`` carried. The
alert FIFO holds 8 records, counting the one on the stream, and an entry is
reserved at the decision so that a record never finds the FIFO full after it
was counted as queued. The stream's ready reaches the reserved count and the
FIFOs' counts only as the select between the count, its increment and its
decrement, each formed from registers. The evidence is held in a FIFO of its
own (8 entries of 192 bits) that is written and popped with the record FIFO,
because one array of both, 5,536 bits, is larger than the 4,096 bits that
synthesis builds from registers. An assertion keeps the two counts equal.

Pane records are built for every slot of kind event with a non-zero
``pane_step`` while ``pane_stats_en_i`` is high. The unit keeps 16 pane
counters of accepted events other than heartbeats, indexed by the low 4 bits of
the pane number, and the accepted and rejected counts since reset. The
advancing slot first clears the panes that leave the window (all of them for a
step of 16), and the window total in its record is the sum of the remaining
counters, taken before its own event is counted. The sum takes four cycles.
The counters are reduced to a sum word and a carry word by the library's
carry-save reducer (``vq_carry_save``), the lower halves of the two words are added with the carry registered, then the
upper halves, and the last cycle only delays the total. The accepted and rejected counts in the record are those before
the slot. Every write to the statistics FIFO is registered once on its way,
and the entries in use count a write in flight.

Heavy-hitter records are taken from the tracker's valid and ready port.
``hh_ready_o`` is a register, formed one cycle ahead. While
``hh_stats_en_i`` is high, it rises when the statistics FIFO will have at
least two free entries in the next cycle, counted before any pop, and no
pane record is being summed or will start with the slot now arriving, so that
a pane record always finds room behind a run of heavy-hitter records. While
the enable is low, records are taken and discarded. The enable is registered
beside the ready, so a change of ``hh_stats_en_i`` applies to records taken
from the next cycle on. ``hh_ready_o`` is low in reset and during the RAM
sweep. The statistics FIFO holds 16 records.

The stream takes the alert FIFO first at every record boundary. Beats follow
each other without a gap, so the stream sustains one alert record every 12
cycles. A pane record that finds the statistics FIFO full is dropped and
counted.

Each of the three FIFOs (records, evidence and statistics) presents its head
record from a register, so the beat multiplexer of the stream never sees the
FIFO's read multiplexer. Two head registers take turns. The selected one
holds the head, and the other is loaded in every cycle with the record behind
it. The stream pops a FIFO when it takes the last beat of a record into its
beat register, which follows ``dma_tready_i``, and the pop only flips the
selection and moves the read pointers, so the ready loads no data register. A
record written into an empty FIFO goes straight into the selected register,
and one written behind a lone head into the other, so a waiting record still
has its first beat on the stream in the cycle after the last beat before it
is taken, and the latency is unchanged. After a pop the other register holds
the record behind the new head from the second cycle on. Two pops are
therefore never allowed in consecutive cycles, which holds because every
record has at least four beats. The output multiplexer between the two
registers takes its select from copies of the selection, one for each 64 bits
of the record, each loaded with the selection's next value, so that no
register drives the select of a whole record into the beat multiplexer.
Assertions check both registers against the FIFO's array, the copies against
the selection and the spacing of the pops.

Alert burst
~~~~~~~~~~~

An alert waits for the alert records ahead of it (12 beats each) and for the
rest of at most one statistics record that started before it was queued (at
most 4 further beats). With ``n`` alert records ahead, its first beat is at
most ``10 + 4 + 12n`` cycles after its slot reaches stage 0. The upstream
units take 58 cycles of the 120-cycle target, and the tracker adds none
because it runs beside them. The target therefore holds with up to four
records ahead of an alert (62 cycles here, 120 in all), and the
specification's bound of three records ahead gives 50 cycles here and 108 in
all. The FIFO's 8 entries hold those records and the alert itself.

Outputs from registers
----------------------

Every output that goes to another unit or to the block's ports leaves a
flip-flop that drives that output and nothing else, so that the load and
wiring of the receiving unit never reach a path inside this one. Where the
unit needs the same value itself, it keeps a copy of its own, marked to be
kept apart by synthesis.

====================================================  ================================================
Output                                                Register
====================================================  ================================================
``slot_o``                                            last register of the slot line (stage 9)
``thr_req_o``                                         request registers, loaded in stage 7
``tbl_resp_o``                                        response register, loaded in stage 8
``init_done_o``                                       copy of the two sweeps' end, one cycle after it
``dma_tdata_o``, ``dma_tlast_o``                      beat registers of the stream
``dma_tvalid_o``                                      copy of the stream's valid register
``alert_o`` to ``alert_dropped_o`` (four pulses)      pulse registers, loaded from the decision in
                                                      stage 8
``stats_dropped_o``                                   drop register of the statistics writer
``hh_ready_o``                                        copy of the ready register, formed a cycle
                                                      ahead
====================================================  ================================================

The take of a heavy-hitter record inside the statistics writer reads its own
copy of the ready register. ``dma_tkeep_o`` is tied to all ones and the
response data bits outside the alert state fields are tied to zero, so they
carry no logic. The own registers cost no cycle on the alert path. The response still leaves with its
slot, the sweep ends one cycle later, and the four event pulses reach the
counters one cycle after the decision.

Table reads
-----------

A table read of table 8 (alert state) returns, for the participant in the
index, the four class bits in bits 3:0, the pair bit in bit 4 and ``T`` in bits
127:64. The pair bit is that of the key given in bits 15:0 of the command data,
a symbol or a session by the key mode. A participant not below the
participant count reads as zero, and so does the pair bit of a key not below
the symbol count. The response is formed in stage 8 from the state that the
slot's own stage 8 sees and registered, so it is valid for one cycle, together
with the command slot on ``slot_o``. A read during the RAM sweep returns zero.

Reset
-----

A core reset clears the control state and the FIFOs and holds
``dma_tvalid_o`` low. Both RAMs are then swept with zero words, one row a
cycle. The sweep takes 32,768 cycles in the full build and 256 in the reduced
build, and ``init_done_o``, a register, rises in the cycle after it ends. Events that arrive during the
sweep are passed on but not evaluated. The active configuration resets to all
zeros, which enables no class, until the first load.

Verification
------------

The unit testbench (``make test-alert``) drives slots directly and checks every
output against a reference model written from the specification, with exact
arithmetic for the products and the virtual schedule and a map of pair bits
per key. It runs on both builds, on the reduced build again with
``SLOT_DELAY`` 2 and the tracker's result driven two cycles after its slot,
and on the full build again from a random start state. The testbench forms
the evidence beats from the episode's fields by the specification's layout,
for spoof and layer and for momentum. A second testbench drives the class tests alone, because the
unit testbench's counts rarely reach products above 2^32.

=====================================================  ==================================================
Test                                                   Result
=====================================================  ==================================================
each class raised, held, cleared and raised again      12 alerts, as counted by hand and by the model
suppression by suspect or quarantine, then raised      1 alert, 2 suppressed
replaces made suspect by their second book operation,  1 alert, 2 suppressed, 1 trigger
then a replace that leaves the symbol sound
spoof, layer and both, a pattern and a rate class in   6 alerts, evidence beats as driven, zero in the
one record, a rate-only record with stray evidence     rate-only record
pattern classes under the rate limit, bucket of one    2 alerts, 2 suppressed, state bits unchanged
pattern alerts on a full alert FIFO, DMA stalled       8 queued, 2 dropped, the dropped rate class raised
                                                       by the next event
momentum alone in both directions, beside a rate        6 alerts, momentum evidence beats as driven, zero in
class, rate-only with stray momentum evidence, and     the rate-only record
with its enable clear
momentum under the rate limit, bucket of one           2 alerts, 2 suppressed
momentum and layer on a full alert FIFO, DMA stalled   8 queued, 2 dropped
rate limit with a bucket of one, then raised           2 alerts, 2 suppressed
saturated distances in stream time                     4 alerts
pair class on two symbols, restart, session keying     per-key bits, table reads match the model
throttle request of every slot, in every test          kind, epoch, participant, stream time, command
                                                       and mask match the model in every slot
trigger mask limited by ``THR_CLASS`` and              4 triggers as counted by hand, a set state bit
``CLASS_ENABLE``, blocked symbols, heartbeats and      stopping the alert but not the trigger, none for
rejects                                                a blocked symbol
triggers under the rate limit and with the alert FIFO  2 and 9 triggers, beside 1 rate-suppressed alert
full                                                   and 1 dropped
pair class after two sketch restarts, with throttle    left out up to the restart slot's pane plus 15,
commands between the events                            4 triggers, commands carried unchanged
back-to-back events of one participant                 model match, table reads match
pane and heavy-hitter record formats                   every beat matches the model
latency with empty FIFOs                               10 cycles, 12 with ``SLOT_DELAY`` 2
five alerts in consecutive slots behind a pane record  56 cycles for the last
full alert FIFO, DMA stalled                           8 queued, 4 dropped, the dropped ones raised later
full statistics FIFO                                   16 queued, 4 dropped
alert behind queued statistics                         taken at the first record boundary
random traffic, 2 x 20,000 slots, with epochs and      model match, 2,443 alerts and 1,436 rate-suppressed
pattern classes on one event in 20, momentum in a      from the start of the test, and 4,507 throttle
third of them, and a random ``THR_CLASS`` at each      triggers over the whole test (full build, seed 1)
epoch
reset with records in flight                           ``dma_tvalid_o`` low, state cleared
class tests alone (``vq_alert_eval``), 200,000 random  every on and off result matches exact 64-bit
inputs, a third with the two products of a ratio       products
test within a few units of each other
=====================================================  ==================================================

Synthesis
---------

The unit was synthesized alone at full size at the slow corner with the
project's constraints (``make JOBS=4 synth-vq_alert``), against the loads of
the units that read its outputs and with the 12% margin of the present flow.

=========  =========  ===========  ======  =============  ===============
Cells      Registers  Area (um2)   Macros  Slack, all     Slack, between
                                           paths (ps)     registers (ps)
=========  =========  ===========  ======  =============  ===============
144,556    34,057     404,286      1,664   27.1           49.8
=========  =========  ===========  ======  =============  ===============

The clock is met on every path. The worst of all paths are the slot outputs
(``slot_o``) into their 120 fF load. The worst between registers is the
limit sum of stage 5 (``delta_q`` into ``limit_idle_q``), followed by the
other sums of that stage, ``tau - TOKEN_NS`` in stage 3 (81.3 ps) and the
schedule add of stage 8 (108.2 ps). The worst path from an input runs from
``dma_tready_i`` into the statistics FIFO's count and leaves 51.9 ps. The
synthesis tool's estimate after layout misses by 34 ps on the output
``hh_ready_o``, and by 27.9 ps between registers, in the select of stage 6
in front of the decision loop.

The reports of the target can leave out the paths through the beat
multiplexer of the DMA stream, which is kept as a net of its own, because without it synthesis
moved the ready's enable in front of the multiplexer and missed the clock
from ``dma_tready_i``. The figures above were therefore also read from the
netlist, timed again as written with the flow's libraries, constraints and
wire estimate. That timing gives the same worst paths as the reports, and
the paths into the stream's beat register leave at least 576 ps. The record
FIFO holds 4,000 bits and the evidence FIFO 1,536, both built from
registers, and each FIFO adds two head records.
