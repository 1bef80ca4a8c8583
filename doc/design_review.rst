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
     - ``test-otable`` (90% load with random keys),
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
     - ``test-otable``, ``test-top-errors``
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
