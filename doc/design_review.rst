Design review
=============

The architecture was reviewed before design by engineers who had no part in
it, working from the requirements and the plan alone. Each fault below was
shown with a concrete failing case, and the plan was changed. The last column
names the test or run that covers the case, with its make target.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Packed 46-message frames at line rate, held until the UDP checksum is
       known and then drained one slot a cycle, put the first message of a
       frame about 330 core cycles after its last byte, against a target of
       120.
     - high
     - Messages pass cut-through as they complete. Each carries a CRC-16 of
       its first 30 bytes, checked before it reaches any state. UDP checksum,
       frame error and length are counted per frame at its end.
     - ``test-top-line_rate`` (latency of every message of a frame),
       ``test-top-errors``, ``test-ingest``
   * - 2
     - Two back-to-back events of one pair read the sketch row counters before
       the first one's conservative-update increments are known, so the
       estimate falls below the exact count.
     - high
     - Increments are 0 or 1, so each row's comparisons are computed for both
       outcomes of the previous increment and selected late. The decision
       loop closes in one cycle.
     - ``test-sketch`` (back-to-back same key and same row word), estimate
       check in every top-level test
   * - 3
     - A session carried on both ports loses a frame on the leading port. The
       gap opens, and the other port's copies are dropped as duplicates.
     - high
     - No A/B arbitration in this release. The specification states that a
       loss on either port opens a gap.
     - ``test-top-dual_loss``, ``test-seq``
   * - 4
     - Both feeds fall silent longer than a limit on timestamp jumps. Every
       later message is rejected and stream time never moves again.
     - high
     - Timestamps are bounded by the time input plus a configured skew. A jump
       of 16 panes or more empties the windows and rephases the pane
       boundary.
     - ``test-top-silence``, ``test-seq``
   * - 5
     - After 200 us of silence at 6.25 us panes, a 5-bit pane tag aliases and
       nothing expires.
     - high
     - Pane advances are clamped to 16 per event, and tags hold 20 bits of the
       pane number.
     - ``test-window``, ``formal-window``
   * - 6
     - A port's asynchronous reset clears the published Gray write pointer in
       one multi-bit step, and the core reads a stale entry.
     - high
     - The port reset never clears the published pointer. The core discards
       the unread entries, counts them, and acknowledges the flush before the
       port restarts.
     - ``test-ingest``, ``test-top-port_reset``
   * - 7
     - A 1 s window of 4 panes lets a 24-bit pane counter wrap.
     - high
     - A window is always 16 panes, so a pane counter sees at most 12.2M
       events.
     - ``test-window`` (longest pane at the maximum rate into one
       participant)
   * - 8
     - A seed switch restarting every window loses the participant counters,
       and the pair estimate falls below the exact count.
     - high
     - Seeds and key mode restart the sketch alone. For one window the pair
       estimate adds the participant's pre-switch messages, an upper bound.
     - ``test-sketch``, ``test-top-seed_switch``
   * - 9
     - Heavy-hitter statistics fill a shared output FIFO while the DMA stalls,
       and the next alert is dropped or waits behind about 500 beats.
     - high
     - Separate alert and statistics FIFOs, with alerts first at every record
       boundary.
     - ``test-alert``, ``test-top-backpressure``
   * - 10
     - At 90% load with single-entry buckets, 65% of adds relocate with about
       9 moves each, more than the idle slots can carry, and the stash fills.
     - high
     - Buckets of 4 entries. About 24% of adds relocate, with under two moves
       each.
     - ``test-order`` (90% load with random keys),
       ``test-top-throughput``

Second review
-------------

These cases were found by reading the plan and the requirements.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - A resynchronized symbol has resting orders that the exchange cancels
       later. The table no longer holds them, the cancel is an unknown order,
       and the symbol turns suspect again, so it is excluded from alerting
       almost for good.
     - high
     - An operation on an absent order is rejected and counted but does not
       mark the symbol suspect. A lost add already shows as a gap.
     - ``test-order``, ``test-top-errors``
   * - 12
     - A message with a good CRC is rejected by the validator, the expected
       sequence number stays, and the next valid message opens a false gap
       that quarantines the whole session.
     - high
     - The sequence rules are applied to every message that passes the CRC
       and session checks, whatever its other checks give.
     - ``test-seq``, ``test-top-errors``
   * - 13
     - An alert suppressed on a suspect symbol sets the participant's state
       bit, so later abuse on clean symbols raises nothing.
     - high
     - State bits are set only when a record is queued.
     - ``test-alert``
   * - 14
     - The two ports' normal skew lets a bid overtake the cancel of the offer
       it crosses, and a healthy symbol turns suspect.
     - high
     - A symbol turns suspect for a crossing only when an event finds it still
       crossed after a configured grace in stream time.
     - ``test-book``
   * - 15
     - One pair-rate state bit per participant hides a second abused symbol,
       and a quiet symbol clears the bit.
     - medium
     - The pair class keeps its state bit per sketch key.
     - ``test-alert``
   * - 16
     - A newly promoted heavy hitter starts with an exact count of 1, becomes
       the smallest slot, and is evicted at once.
     - medium
     - The slot stores the sketch estimate at promotion and is ranked by it
       plus the exact count for one window.
     - ``test-heavy``

Findings in design and verification
-----------------------------------

These cases were found by the protocol models, the formal proofs, synthesis
and the tests after the plan was fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - A retransmitted add reaches a session between its resynchronization and
       its first live message. It synchronizes the session on an old number
       and an order that had ended is applied again.
     - high
     - A retransmission never synchronizes a session. While the session is
       unsynchronized it is counted as a replay and changes nothing.
     - ``test-seq``, ``test-top-resync_replay``, ``make model``
   * - 18
     - A message is lost just before software resynchronizes a session that
       is in sequence. No gap opens, so the lost order's symbol is neither
       quarantined nor suspect.
     - high
     - Resynchronizing a session that is in sequence quarantines its row of
       the session-symbol map.
     - ``test-seq``, ``test-top-resync_loss``, ``make model``
   * - 19
     - A live copy of a message is still in the slower port when its session
       is resynchronized. It synchronizes the session on its own number and
       is applied a second time, and no gap follows if the feed has ended.
     - high
     - A session resynchronization can carry a start number. With its start
       flag the session is in sequence at that number, so a late copy is a
       duplicate. The flag-clear form keeps the case, and the specification
       requires the start flag for a session carried on both ports.
     - ``test-seq`` (``start_dual``, ``start_states``),
       ``test-top-resync_inflight``, ``make model``
   * - 20
     - An add makes a new far price while the overflow row is full and a
       re-centering move is under way. Whether the level fits, and so
       ``OVERFLOW_FULL``, depended on how far the move had got.
     - medium
     - A move stops one tick before the step that would push a level out of
       the window while the overflow row is full. The settled window and the
       longest move are stated in the specification.
     - ``test-book`` (longest move, stop short), ``test-top-replace_window``
   * - 21
     - ``TABLE_FULL`` depended on where relocation had placed each entry, so
       no model could predict it and the stash corner case went unchecked.
     - high
     - The specification states when a refusal is certain (80 live orders
       sharing the add's four buckets) and when it is possible at all. A
       checker in the order table asserts that every refusal finds all 16
       candidate entries and all 64 stash entries live.
     - ``test-order``, ``test-top-stash``, ``formal-order``
   * - 22
     - A cancel of an order of a symbol that was just resynchronized gave
       ``STALE_ORDER`` or ``UNKNOWN_ORDER`` depending on how far the scrubber
       had got.
     - medium
     - The cause is chosen by the message's symbol against the symbol of the
       latest resynchronization.
     - ``test-order``, ``test-top-stash``
   * - 23
     - The order-table forwarding proof from reset reached the stash but not
       a full stash or a relocation within its depth.
     - medium
     - A second proof starts from a filled table, and its cover traces reach
       a full stash at step 18 and a relocation at step 25 within a depth of
       28. Exclusive ownership is a property of its own.
     - ``formal-order``
   * - 24
     - Heavy-hitter pane starts in flip-flops took 186,000 registers and
       800,000 cells, more than the rest of the core logic.
     - high
     - The earlier panes' counts sit in pane RAMs behind the RAM wrapper.
       Registers keep the key, rank, current-pane count and occupancy.
     - ``make synth-vq_heavy``, ``test-heavy``
   * - 25
     - Ranks cannot be aged from a RAM at a pane advance, and a sweep timed in
       cycles would make eviction depend on timing that no model sees.
     - high
     - Ranks are stored and re-ranked one slot per counted event from a read
       eight events earlier, voided by an advance or a promotion.
     - ``test-heavy``, ``test-top-backpressure``
   * - 26
     - Two ratio-test products share their upper 16 bits but differ in the
       carry into them, and a split compare gives the wrong answer.
     - high
     - The upper halves are compared with a difference of minus one, zero or
       one picked by the two carries.
     - ``test-alert`` (class tests against exact products)
   * - 27
     - Synthesis sized each unit to its own layout estimate and traded the
       rest of the period for area, undoing hand-built fast adders, so unit
       netlists landed up to 190 ps either side of the clock.
     - high
     - Synthesis optimizes register-to-register paths with a 12% margin and
       reports slack against the clock itself.
     - ``make synth``
   * - 28
     - The throughput target was measured only on the reduced build.
     - medium
     - A full-size test loads the table to 117,964 orders and reads
       ``RELOCATIONS``.
     - ``make test-top-throughput_full``
   * - 29
     - An APB write decoded its address in the access phase into write
       enables that drive hundreds of loads. With the whole design timed at
       full size, ``paddr_i`` to the configuration settle counter missed the
       clock by 134 ps under the input budget.
     - medium
     - The address, write flag and write selects are registered in the setup
       phase and in wait states. Reads are one AND-OR over one-hot address
       fields.
     - ``make synth``, ``test-csr`` (writes whose setup phase falls in reset
       or in the first cycle after it), ``test-top-registers``
   * - 30
     - The platform's 128 x 64 register-file tile has its M4 supply rails
       24 nm from its signal pins, so routes into most pins break the
       wide-metal spacing. The sketch left 7,964 router violations.
     - high
     - Arrays of more than 64 words are built from 64 x 64 tiles.
     - ``make pnr PNR_TOP=vq_sketch`` (routed and proved equal to the RTL),
       ``make pnr-gates`` (the netlist with the macro models)
   * - 31
     - The relocation candidate sticks on an empty stash entry at the
       round-robin pointer, and entries with free candidate entries are left
       in the stash until the next stash write.
     - medium
     - None needed in the design, which picks past empty entries. The
       specification bounds no relocation latency, so the test holds its own
       bound of 100 cycles.
     - ``test-order`` (drain)
   * - 32
     - A table read leaves data bit 32 set, and a later session
       resynchronization that does not write the data words again becomes
       one with the start flag.
     - medium
     - None in the design. The specification requires software to write the
       start flag with every session resynchronization.
     - ``test-top-resync_inflight`` (a flag-clear resynchronization after an
       order read)
   * - 33
     - With the whole design timed from the unit netlists, ``penable_i``
       reached the write strobe of the control unit, which drives 652 loads,
       and missed the input budget by 175 ps.
     - medium
     - Each write strobe is decided in the setup phase and registered, since
       APB always follows a setup phase with an access phase. ``penable_i``
       reaches eight registers. The address, data and read data registers
       load in every cycle.
     - ``make synth``, ``test-csr``, ``test-top-apb_stress``
   * - 34
     - A counter read in the transfer right after a ``COUNTER_CLEAR`` write
       returned the value from before the clear.
     - medium
     - Counters read as zero in the cycle in which the clear is applied.
     - ``test-csr``, ``test-top-apb_stress``
   * - 35
     - The error response was held in a register into the setup phase of the
       next transfer.
     - low
     - ``pslverr_o`` is high only in the access phase of the failing
       transfer.
     - ``test-top-apb_stress`` (testbench assertion of the APB protocol)
   * - 36
     - The arrays on register-file macros were never simulated or linted,
       because simulation and lint ran without the macro define, so a wrong
       bank select or write mask would have reached the netlist unseen.
     - medium
     - One tile array serves both RAM wrappers. A unit test runs the wrappers
       with the macro models against the testbench's own array, and lint
       reads every build with the macros as well.
     - ``test-ram``, ``make lint``
   * - 37
     - A unit laid out alone took its port delays from the ideal clock edge
       while its own clock tree reached the registers up to 570 ps later, so
       hold repair padded every input path and the book missed setup on one
       of them.
     - high
     - The layout constraints time the ports against virtual clocks that take
       the clock tree's arrival at the registers.
     - ``make pnr PNR_TOP=<unit>``
   * - 38
     - At full size ``vq_pdir`` met 575 MHz by 3.4 ps before layout, and the
       synthesis tool's own estimate after placement missed by 12 ps. The
       path was the 29-bit sum of the window bank's running totals, built as
       a ripple chain, and next to it the same-key select in front of the
       pane counters' 3:2 counters.
     - high
     - The running totals and the pre-restart count are added by a prefix
       adder, the counters of both sources of a word are reduced before the
       same-key select, and the current pane is decoded a cycle early. The
       latency stays at 7 cycles.
     - ``make synth-vq_pdir``, ``make synth-vq_window_bank``,
       ``make synth-vq_sketch``; ``test-window``, ``test-pdir``,
       ``test-sketch``, ``make formal``
   * - 39
     - The specification bounded no relocation wait. Adds into the stash,
       each cancelled just before its relocation turn, put every idle slot on
       a candidate that had just gone. The pick did not move on, and the last
       stash entry waited 198 idle slots, as long as the stream lasted.
     - medium
     - Every relocation turn moves the pick past its candidate. The
       specification bounds the wait at 128 idle slots and one relocation at
       13 steps, and a checker in the order table asserts both.
     - ``test-order`` (starve), the bound monitor in
       ``test-top-throughput`` and ``test-top-throughput_full``,
       ``make formal`` (from the filled start)
   * - 40
     - The relocation run of the order-table pipeline model explored
       2,391,002 states in 379 s, past the five-minute limit of a protocol
       model.
     - low
     - Adds of quantity 1, a stash of one entry in the run with generations,
       and fields that no later stage reads left undefined: 442,819 and
       616,682 states, 77 s and 75 s.
     - ``make model``
   * - 41
     - A virtual port clock had one latency for both corners, so in the BC
       check an output had to hold past the WC tree. The whole reduced
       ``vq_top`` missed hold at BC by 99.0 ps on ``dma_tdata_o`` and the
       MAC ``tready`` outputs, and every unit laid out alone was padded for
       the spread between the corners (the book held 34,186 hold buffers).
     - medium
     - From the clock tree on, each corner is timed in a mode of its own, in
       which the port clocks take that corner's earliest and latest tree
       arrival. The port budgets are unchanged.
     - ``make pnr PNR_TOP=<unit>``, ``make pnr`` and ``make pnr-check`` on
       ``vq_top``
   * - 42
     - A clean-clone CI run took 32 minutes against the half-hour aim, 20 of
       them in ``make coverage``, which rebuilt every test from a scrape of
       make's dry-run output and compiled the order table testbench's
       150,000-line test program at ``-O1`` for each of its five parameter
       sets.
     - medium
     - The test targets take the simulator as ``SIM``, and coverage reruns
       them under Verilator, each model built once and ahead and a large
       generated file compiled at ``-O0``. Lint builds run side by side,
       formal tasks at once, and the longest tests start first.
     - ``.ci/run`` on a clean clone, ``make coverage``
   * - 43
     - After the shared configuration struct grew, synthesis built the
       book's re-centering scan differently: from the walk position through
       the 64:1 select of a flag group, its priority encoder and the probe
       decision to about 150 bits of the hold register, unbuffered, it missed
       575 MHz by 88.0 ps at full size. The book's RTL had not changed.
     - high
     - The scanned group is kept in a register, formed a cycle ahead for the
       group kept and for the next one, and a free engine loads the plan's
       step fields every cycle, so only symbol, side and probe wait on the
       scan. The engine's timing and outcomes are unchanged.
     - ``make synth-vq_book``; ``test-book``, ``test-top-replace_window``,
       ``test-top-crossed``, ``test-top-suspect``
   * - 44
     - The pattern tracker's first two stages carried their slot without a
       reset. After a core reset with only empty slots, their stale flags made
       a phantom eviction pulse, a phantom symbol resynchronization that left
       one symbol's generation at 1, and non-zero evidence on the result.
     - high
     - The flags of those stages count only once a slot has arrived after
       the reset, through a two-bit line that is reset.
     - ``test-pattern`` (reset from random start states), ``make formal``
   * - 45
     - With the tracker in ``vq_top``, the book's epoch output reached every
       bit of the tracker's active configuration through one unbuffered
       select, and the whole design missed 575 MHz by 156.4 ps there.
     - medium
     - The epoch and load strobes and the pending configuration are
       registered before they select the slot's configuration, which moves
       the selection to the tracker's stage 1 with the same outcome.
     - ``make synth-top``, ``test-pattern``, ``test-top-pattern_limits``,
       ``test-top-reconfig``

Spoofing and layering detection
-------------------------------

The addition was reviewed in the same way, from the requirements and the
whole plan, before its design.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A participant whose ask fills every half second under a 1 s window
       keeps one episode open all day. At 10:00 it pulls 10,000 bids against
       a 500-lot fill, but the episode holds 360,500 traded, so the ratio
       fails, and a class that fired once that day never fires again.
     - high
     - Each episode keeps its start. A trade more than one window after the
       start closes the episode and opens a new one with cleared totals and
       fired bits.
     - ``test-top-pattern_steady``, ``test-pattern``
   * - S2
     - A market maker replaces its 500-lot bid 20 times as the best moves a
       tick after one ask fill. Counting each replace's old quantity as
       pulled gives 10,000 pulled and one level per tick, so both classes
       fire on normal requoting.
     - high
     - A replace withdraws only what leaves the layer distance: the old
       quantity when the new price is outside it, else the old quantity less
       the new where that is positive. An event that withdraws nothing marks
       no level.
     - ``test-top-pattern_requote``, ``test-pattern``
   * - S3
     - Whether an expired way is still held depends on whether the scrubber
       reached its set, which depends on idle slots, so allocation differs
       from the model, and a window lengthened at an epoch reopens an expired
       episode in an unswept set.
     - medium
     - A way whose episodes are all closed is free whatever the scrubber did.
       Allocation takes the pair's own way, else the lowest free way, else
       the earliest deadline with the lowest way on a tie. Each episode keeps
       the deadline set with the window of its last trade.
     - ``test-top-pattern_sets``, ``test-pattern``, ``make formal``
   * - S4
     - A gap quarantines the symbol and a phantom best makes its book suspect.
       Pulls against the phantom best fire the spoof class (suppressed), and
       after the resynchronization the same episode stays open with its fired
       bit set, so a real spoof is missed.
     - medium
     - Events of a suspect or quarantined symbol change no episode. Each
       episode keeps the generation of its opening trade and reads as closed
       after a resynchronization, and the wait before a second
       resynchronization of a symbol covers the tracker's scrubber.
     - ``test-top-pattern_resync``, ``test-pattern``
   * - S5
     - The feeds fall silent for 4.4 s and the next message pulls bids. The
       low 32 bits of stream time put the 4.4 s old trade 0.105 s back, so a
       1 s episode reads as open and the spoof class fires.
     - high
     - The tracker keeps its own clock, advanced by each message's stream-time
       step limited to 2^30 ns, with stored times wide enough that no
       scrubber pass can wrap them.
     - ``test-top-pattern_silence``, ``test-pattern``

Momentum ignition
-----------------

The second addition was reviewed in the same way, from the requirements and
the whole plan, before its design.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - With ``IGN_TICKS`` at 3, a best bid of 100 and p's own offer resting
       at 106, p bids 101 and replaces the bid to 102 and then 103, three
       drives with a move of 3. A buyer lifts p's offer at 106 for 200. Taken
       against the bid reference, 106 is beyond 100 + 3 and the class fires,
       although the ask never moved and p only narrowed the spread.
     - high
     - The opening drive also stores the exit side's best before the event.
       An exit counts only at a price ``IGN_TICKS`` beyond that reference,
       and never when the exit side had no best at the opening.
     - ``test-top-momentum_narrow`` (spread-narrowing quotes that must raise
       nothing, and an ignition in which the ask moves)
   * - M2
     - Pairs (100, 7), (2, 643), (5, 546), (8, 449) and (9, 136) share a
       set. Participant 100 trades and takes way 0, the other four each add
       a bid above the best, the drives take ways 1 to 3 and evict way 0,
       and 100's layered pulls find no way. The spoof alert of the previous
       release is lost, even with momentum disabled.
     - high
     - Momentum episodes are held in a pair table of their own, with their
       own tags, allocation and eviction counter. A drive never evicts a
       spoofing episode, and the spoofing outcomes stay as released.
     - ``test-top-momentum_sets`` (colliding pairs with drives and a spoof
       in one set, table reads against the model), the unchanged
       ``test-top-pattern_*`` tests
   * - M3
     - Under a 1 s window with R at 100, p bids 101, 103 and 106 over
       0.8 s, then 107 at 1.1 s. If that drive restarts the episode, it
       reopens with R at 106, one drive and a move of 1, so the exit at 112
       at 1.2 s raises nothing and a clear ignition is missed.
     - medium
     - A drive more than one window after the start of an open episode
       changes nothing. The episode closes at its deadline, at most two
       windows after its start, and the next drive opens a new one.
     - ``test-top-momentum_window`` (a ramp across one window from its
       start, and a drive after the deadline)
   * - M4
     - One episode that never closes keeps its way busy all day. If the
       scrubber clears only free ways, the closed episode beside it keeps its
       stale times, and after some hours its deadline compares as later than
       the clock, so an event reads the old episode as open.
     - medium
     - Each scrubber visit clears every closed episode of every way of both
       tables, and the width of stored times is sized on that pass.
     - ``test-pattern`` (a way held open across scrubber passes with a
       closed episode beside it, the scrubber bound asserted),
       ``test-top-momentum_scrub``

The latency budget was also checked and kept. The momentum path comes to
about 76 cycles of the 120, and about 112 with three 12-beat alert records
ahead of it in the alert FIFO. The momentum evidence fits in beats 9 to 11,
and each pair table and totals RAM keeps one read and one write per slot.

Throttle output
---------------

The third addition was reviewed in the same way by one reviewer, and by a
second who was told the first two findings and looked for the rest.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - With ``PAIR_ON`` at 1,000 and the pair class in ``THR_CLASS``, a
       market maker has 5,000 messages in the window over 50 symbols. New
       seeds take effect at an epoch, and the maker's next add gets a pair
       estimate of about 5,001 (1 from the new sketch and the padding from
       before the switch). The maker is throttled, and so is every busy firm
       at every seed or key mode switch.
     - high
     - For one window after a change of seeds or key mode the pair class is
       left out of the trigger mask. The alert may still report it.
     - ``test-top-throttle_seed_switch`` (busy participants through a seed
       switch with the pair class in ``THR_CLASS``, then a pair-rate abuser
       after the window)
   * - T2
     - Caps 1,000, 200 and 50. A participant at level 3, the maximum, keeps
       triggering, which only extends its end. Software lowers the level 3
       cap to 10, and the participant never gets another command, so the
       gateway keeps it at 50. A gateway restart loses its level, and nothing
       sends it again.
     - medium
     - The caps go in a command of their own, sent after a core reset and at
       every configuration load that changes them. A software refresh sends
       the caps and then, over one sweep pass, the level of every entry above
       0 as a resend. A caps command waits at the head of the line like a
       release-all.
     - ``test-top-throttle_caps`` (a cap change at an epoch with participants
       held at level 3, and a refresh with every level read back from the
       stream)
   * - T3
     - ``THR_DURATION`` is 1 hour and a participant is raised to level 1
       with its end at t0 + 1 h. An epoch lowers the duration to 1 minute,
       and the participant triggers after its hold-off and goes to level 2
       with its end at t0 + 3 min, so more abuse is released earlier.
     - medium
     - A raise sets the end to the later of itself and ``t + D``, as an
       extension does.
     - ``test-top-throttle_duration`` (a duration lowered at an epoch between
       two raises)
   * - T4
     - With a 1 s window a participant sends 80,000 messages in 0.1 s and is
       throttled. Software releases it at 0.4 s, and its next order 1 ms
       later still has 80,001 messages in its window, so it is raised again
       at once with a fresh end.
     - medium
     - A software set or release carries a guard time and writes the
       hold-off end as its stream time plus the guard. A raise from any
       level needs the trigger at or past the hold-off end.
     - ``test-top-throttle_guard`` (a software release during the window's
       decay, with triggers before and after the guard)
   * - T5
     - One participant's end passes at slot s0, and another triggers 100
       slots later. Whether the stream shows the release before the raise or
       after it, with which sequence numbers, and which one is deferred when
       one FIFO entry is free, depends on where the sweep is, which a
       transaction-level model cannot know.
     - medium
     - The specification states what is exact: each participant's own
       sequence of levels and kinds with its release within one sweep pass,
       sequence numbers without a gap, the count of deferred changes and
       every entry as read. The order between participants is free, and the
       testbench checks per participant.
     - ``test-top-throttle_sweep`` (the sweep-dependent cases driven with a
       nearly full FIFO), every ``test-top-throttle_*`` test checked per
       participant, ``test-throttle``

The budgets were recomputed and kept: the first command beat at about 70 of
the 120 cycles, a sweep pass of about 12,800 slots at full size with 32% of
slots free at line rate, a FIFO of 16 commands that never fills while the
gateway takes every beat, and a table of about 0.57 Mbit.
