Top-level verification
======================

The top-level tests run the whole block, ``vq_top``, in a module-based
SystemVerilog testbench and compare everything that it shows at its ports with
the reference model. A test is made in three steps: a Python generator writes
the stimulus, the simulator runs the testbench on it and writes logs, and the
checker runs the model on the logs. The files that pass between the three are
described in *Top-level test harness*. Unit tests and formal proofs are
described with their units.

Testbench
---------

The testbench is the module ``tb`` in ``dv/tb``. It uses no classes, so it
builds in the simulator and in Verilator (``--timing --assert``) alike.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Module
     - File
     - Function
   * - ``tb``
     - ``tb.sv``
     - core clock, time input, resets, the design, merge and APB write monitor, alert latency, watchdog, script interpreter
   * - ``vq_tb_mac``
     - ``vq_tb_mac.sv``
     - one MAC port: own clock, own reset, frame files sent beat by beat, message ends recorded for latency
   * - ``vq_tb_apb``
     - ``vq_tb_apb.sv``
     - APB4 master with read and write tasks, transfers back to back, and assertions of the APB4 rules on both sides of the bus
   * - ``vq_tb_dma``
     - ``vq_tb_dma.sv``
     - record sink with programmable backpressure, AXI4-Stream rule checks, and record capture with the cycles of each record's first and last beat and the beats of a record cut by a core reset
   * - ``vq_tb_gateway``
     - ``vq_tb_gateway.sv``
     - the order gateway on the throttle stream: steady, random or long backpressure, AXI4-Stream rule and command format checks, every beat taken with its cycle, and a drain at the end of the test
   * - ``vq_tb_scrub_watch``
     - ``vq_tb_scrub_watch.sv``
     - bound into the pattern tracker: an error when a set of either pair table goes as many idle slots as the tables have sets without a write, the scrubber bound of the specification, and the worst gap in ``sim.log``

Clocks and time
~~~~~~~~~~~~~~~

The core clock has a period of 1,739 ps. Each MAC port has its own clock of
2,560 ps, and port 1 runs 731 ps behind port 0 so that the two ports never
share edges. The time input starts at zero, is set by the script's ``TIME``
command and advances by 1,739 ps a core cycle, rounded down to whole
nanoseconds. The cycle count that every log uses changes on the falling edge
of the core clock, so every process reads the same number at a rising edge.

The bus-functional models change their outputs 100 ps after the clock edge
with blocking assignments and sample their inputs at the edge. Non-blocking
assignments are not used for them because Verilator 5.052 keeps the first of
two non-blocking assignments to one variable made in the same time step from
a task, where the language keeps the last.

Power-on
~~~~~~~~

All three resets are asserted at power-on, the core's for 16 core cycles
unless ``+core_reset=N`` gives another length. A test declared with
``top_test_random`` starts the design from random state and passes
``+random_start``. In simulation a flop whose asynchronous reset net starts
low takes the reset only at its first clock edge, where the hardware would
clear it at once. Every reset therefore falls from high shortly after time
zero, and the bus models and the merge monitor begin at the second core clock
edge. For the same reason the testbench sets the design's reset
synchronizers released at time zero, so that the reset nets they drive fall
with their inputs. With
``+core_clock_late=N`` the core clock is stopped at power-on and starts ``N``
cycle periods after the core reset is asserted, as it would before a PLL
locks. The reset is then released after its length in periods, whether the
clock has started or not.

MAC ports
~~~~~~~~~

A port sends its queued frame files in order, one ``B`` line a MAC cycle and
``G`` lines as idle cycles. It holds a beat until ``tready`` is high. When the
port's reset is asserted the frame in progress is abandoned, the rest of its
lines are skipped, and the next frame is offered as soon as the reset is
released, so that it starts in the first cycle in which ``tready`` is high.
A frame that had not started is offered again. A port reset is made by the
script or by an ``R`` line of a frame file, which places it a given number of
MAC cycles after the edge that took the last beat of the frame before it.
Each port writes ``macN.log`` with the start of every frame (``S cycle file
line``), every frame cut by a reset (``X cycle file line beats``), every port
reset with the last frame taken whole before it (``P cycle file line``), and
the release of each reset with the first edge after it at which ``tready`` is
high (``U release cycle``).

Every ``M`` line that follows a transferred beat records the message's session,
sequence number and the first core edge at or after the MAC edge that
delivered its last byte.

Merge monitor and latency
~~~~~~~~~~~~~~~~~~~~~~~~~

At every rising edge the monitor reads ``vq_top.merge_valid`` and
``vq_top.merge_slot``. A message slot is written to ``merge.log`` with its
fields encoded back into the 32-byte wire format, a command slot with its
operation, table, index and data, and every completed APB write with its
address and data. A core reset is logged as ``R cycle core`` when it is
asserted. The slot's time must equal the time input at that edge or the one
before.

A message slot whose CRC verified is matched, on its port, to the earliest
recorded message end with the same session and sequence number. Ends passed
over by the match are messages that never reached the merge. An alert record
is matched to the earliest merged message with its session and sequence
number, and its latency is the cycle at which its first beat appears on the
stream less the message's end cycle. No latency is written for a message that
ended before the sink was last fully stalled (``DMABP`` at 100%), because no bound
applies to it.

Every message slot whose message end was recorded is also written to
``arrival.log`` as its merge cycle and the end cycle, so that the checker can
time a throttle command from the message that triggered it.

Throttle gateway
~~~~~~~~~~~~~~~~

The gateway takes beats on ``thr_tdata_o`` with ``thr_tready_i`` and writes
``throttle.log``: a first line ``# gateway MODE`` and then one line per beat
taken with the core cycle and the 64-bit beat in 16 hex digits. Its
behaviour is chosen per test with plusargs:

================================  ==============================================================
Plusargs                          Ready
================================  ==============================================================
``+gateway=steady`` (default)     high in every cycle
``+gateway=random``               low in a random ``+gateway_stall=P`` percent of the cycles
``+gateway=long``                 high for ``+gateway_burst=B`` beats (default 1), then low
                                  until a beat is offered and for ``+gateway_stall=N`` cycles
                                  after it, so that commands pile up behind that beat. With
                                  ``+gateway_stalls=K`` only the first ``K`` stalls are made.
================================  ==============================================================

A long stall therefore starts at a point of the command stream and not of
the clock, which lets a test fill the FIFO at a known step of its script.
The first two beats after a reset are the release-all and the caps, so
``+gateway_burst=2`` stalls from the first command that traffic causes.
After ``END`` the gateway holds ready high until the stream has been idle for
two sweep passes of idle cycles and 500 more, so that the FIFO empties and the
sweep sends what it deferred, and the checker can compare each participant's
last command with the model.

Checks and limits
~~~~~~~~~~~~~~~~~

The testbench fails the run on any of the following:

* the watchdog, 4,000,000 core cycles unless ``+watchdog=N`` is given
* a ``POLL`` that has not matched after 200,000 reads
* a script line that does not parse, a missing frame file, or a script
  without ``END``
* an unknown ``pslverr``, unknown read data or an unknown interrupt outside
  reset
* an APB4 rule broken on either side of the bus: an access phase that does not
  follow a setup phase, a request that changes before the transfer completes,
  ``pready`` or ``prdata`` unknown in an access phase, ``pslverr`` unknown at
  completion or high outside an access phase, or ``pready`` high during core
  reset
* a DMA beat that changes or is withdrawn before it is taken, ``tkeep`` not
  all ones, ``tvalid`` high during core reset, or a record whose length
  differs from its header
* an alert record that matches no message at the merge
* a throttle beat that changes or is withdrawn before it is taken outside a
  core reset, ``thr_tlast_o`` low with a beat, ``thr_tvalid_o`` unknown or
  high during core reset, or unknown data with a beat
* a throttle command whose sequence number does not follow the one before
  (from 0 after a core reset), with a code above 5, set reserved bits, a
  participant out of range, a release-all with fields set, a raise to level 0
  or without classes, a release above level 0, or classes in a release or set

With ``+lossless`` it also checks that every message sent leaves the merge,
and that each session's messages leave it with consecutive sequence numbers.
The line-rate and throughput tests use it, because the model infers
``FIFO_FULL`` from the indices that are missing and so cannot tell a lost
message from a dropped one.

Stimulus
--------

``dv/model/gen.py`` builds every test. Frames are made with scapy as Ethernet
II, optionally with an 802.1Q tag, IPv4 and UDP with correct checksums, and
faults are applied to the finished bytes. Each port's frames are also written
to ``portN.pcap``. ``dv/model/vq_wire.py`` holds the message format, the
CRC-16, the frame builder and the frame-file format.

Headers always end 42 bytes plus a multiple of 4 into the frame, so a
payload starts at byte 2 or byte 6 of a beat. A share of the frames in the
``clean``, ``errors`` and ``line_rate`` tests carries a VLAN tag or IPv4
options to reach both offsets under load.

The order flow is made per session from a record of the orders that the
generator itself has placed, so that cancels, replaces and executions name
live orders. Bids are placed up to 40 ticks below and asks up to 40 ticks above
a fixed price per symbol, so that ordinary traffic never crosses a book.
Timestamps follow each port's position in MAC cycles, optionally faster than
the time input by a factor that the test sets together with the skew
allowance.

A directed case written by hand is a folder in ``dv/tests/cases`` that holds a
``stim.txt`` and any frame files. The generator copies it when the test name
is the folder's name.

Running
-------

Each test is a make target ``test-top-NAME`` that writes into
``build/top/NAME``. The reduced build is used unless the name ends in
``_full``. Seeds are fixed per test in ``dv/tb/top.mk``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - Purpose
     - Covers
   * - ``registers``
     - reset values of every register, errors on unmapped addresses and read-only registers, a commit applied at once before the first message, port registers refused while the port is enabled, interrupt clear, the limits table and unlisted tables
     - register map
   * - ``smoke``
     - one port, one session: adds, cancel, partial cancel, replace, execute and heartbeat, table and counter reads, one rate alert
     - path from MAC to alert
   * - ``clean``
     - both ports, eight sessions, 3,600 messages in frames of 1 to 46, all classes enabled, pane statistics, a session resynchronization, every table read back
     - clean traffic, counter identity
   * - ``errors``
     - every frame drop and end-of-frame count, every message reject cause except ``TABLE_FULL``, gaps, duplicated frames, a symbol and a session resynchronization, a full message FIFO behind a paused merge, a disabled port and APB errors, at about 5% bad input on sessions and symbols of their own
     - robustness requirement, review 11 and 12, clean sessions unchanged
   * - ``dual_loss``
     - one session on both ports with a loss on the leading port, then on the trailing port, and a resynchronization
     - review 3
   * - ``silence``
     - silences of 5 ms and 40 us, a timestamp 10 s ahead that is rejected, and one 2 s ahead that is accepted under a wide skew allowance
     - review 4
   * - ``port_reset``
     - each port reset alone in mid-frame while the other port runs, a frame offered in the first cycle after ``tready`` rises, counters cleared and traffic again
     - review 6, reset rule of the requirements
   * - ``port_reset_paused``
     - port 0 reset while the merge is paused and holds 3 to 11 of its messages, the pause kept for 5,000 cycles after it: ``tready`` high soon after the release, the 4 messages that the core read leave the merge after the pause, and the rest are counted under ``PORT_RESET``
     - port reset and merge pause of the specification
   * - ``port_reset_frame_end``
     - port 0 reset 0 to 6 MAC cycles after the last beat of four frames of two messages at full rate, some frames ending with an end-of-frame cause: every message ends under ``MESSAGES`` or ``PORT_RESET``, and every frame under ``FRAMES`` and its causes
     - port reset of the specification
   * - ``core_reset``
     - a core reset just after packed frames on both ports, while their messages are still in the core, an APB read in the first cycle after it and a write during the sweep, frames that meet the cleared port enable, the block set up again
     - reset rule of the requirements
   * - ``core_reset_frame``
     - the same with the reset inside the last frame of each port
     - reset rule of the requirements
   * - ``core_reset_frame_end``
     - a core reset of 16 cycles asserted 3 to 10 MAC cycles before the last beat of a frame of four messages at full rate, so that the frame ends during the reset: it is counted once under ``NOT_READY``
     - core reset of the specification
   * - ``core_reset_frame_sweep``, ``core_reset_frame_sweep_disabled``
     - from a clean block each time, one frame of four messages (22 beats, every beat valid) on port 0 and then on port 1, enabled or disabled, with a core reset of 16 cycles that falls 0.1 to 2.9 MAC cycles before the edge that takes the frame's last beat, in tenths of a cycle and clear of every edge by a twentieth, or 0.1, 0.2, 0.3 and 0.5 cycles after it, and every counter read after the sweep: a frame whose last beat comes after the fall is counted once, under ``NOT_READY`` or ``DISABLED``, one that ended before it leaves no count, and the port's next message index shows only the messages cut before the fall
     - core reset of the specification
   * - ``core_reset_frame_start``
     - from a clean block each time, one frame of four messages (22 beats, every beat valid) on enabled port 0 and then on enabled port 1, with a core reset of 16 cycles whose fall lies from 3.9 MAC cycles before to 0.9 cycles after the edge that takes the frame's first beat, in tenths of a cycle and clear of every edge by a twentieth, and every counter read after the sweep: a frame whose first beat comes before the second MAC edge after the fall counts once under ``NOT_READY``, a later one under ``DISABLED``, and the port's next message index shows no message cut
     - frame acceptance and core reset of the specification
   * - ``core_reset_port_reset``
     - on each port, a port reset after a frame that started during a core reset of 60 cycles, and after one in progress at it, while the core reset is held, a port reset 0.25 to 1.25 MAC cycles after the release of a 24-cycle core reset that cuts a second frame, and one 3 to 4 MAC cycles after it, every counter read after each case: the counts of the first three cases are lost and the last is kept
     - core reset of the specification
   * - ``core_reset_slow_sink``
     - a core reset in rate-alert traffic behind a sink ready 40% of the time, with pane and heavy-hitter statistics on, inside the last frame of port 0 and just after the last frame of port 1, an APB read and a frame on port 1 in the first cycle after it, then the block set up again and the same traffic behind the same sink
     - reset rule of the requirements, review 9
   * - ``power_up_2`` to ``power_up_12``
     - the design started from random state with a core reset of 2 to 12 cycles and no input at all, every counter read after 500 cycles and again after the initialization sweep
     - control state reset, reset rule of the requirements
   * - ``power_up_late_12``, ``power_up_late_40``
     - the same with core resets of 12 and 40 cycles during which the core clock starts one cycle before the release
     - reset with the core clock stopped
   * - ``power_up_stopped_12``
     - the same with a core reset of 12 cycles and the core clock started 8 cycles after the release, so that the synchronizer gives the core its only two edges in reset
     - reset with the core clock stopped
   * - ``power_up_full``
     - ``power_up_4`` at full size
     - full-size build
   * - ``resync_order_key``
     - after each of 20 core resets, one add of a key as the first add, a symbol resynchronization of the key's own symbol, of another symbol with an order, of a symbol without orders or of one out of range, then a partial cancel, cancel, execute, replace or second add of the key, with the order, both symbols and the counters read
     - order table checker across a resynchronization
   * - ``line_rate``
     - packed 46-message frames at the minimum gap on both ports, with a rate alert ending at every position of a frame
     - review 1, latency target
   * - ``backpressure``
     - pane and heavy-hitter statistics behind a sink ready 75% and 60% of the time, statistics that outrun the sink, and a fully stalled sink that drops alerts
     - review 9
   * - ``reconfig``
     - thresholds, lifetime, distance and classes changed after a drain, a second commit while one is pending, a shadow written after the commit, then window length, key mode and seeds, with the heavy-hitter slots read before and after the key mode changes
     - reconfiguration requirement
   * - ``seed_switch``
     - seeds changed in mid-stream under the pair class, sketch reads before, during and after the window that follows the switch
     - review 8, corner case
   * - ``crossed``
     - a lost cancel leaves a stale best bid that a later ask crosses beyond the grace, symbol and session resynchronization, and a crossing healed within the grace by a cancel on the other port
     - corner case, review 14
   * - ``replace_window``
     - a replace that moves an order far beyond the window on each side, far levels until the overflow row holds 32 and one more that fails with ``OVERFLOW_FULL``, a replace back into the window, the 32- and 33-tick trigger, and a move that stops short
     - corner case
   * - ``stash``
     - two keys that share their four buckets, each added once per session, so that 80 orders fill their candidate entries and the stash: the 81st and later adds are refused, an order of other buckets is still accepted, 8 cancels make room for 8 adds and the next is refused again, ``STASH_FULL`` is set, cleared and set again, and a symbol resynchronization frees the group's stale entries for 17 adds, a stale cancel and 4 stale keys added anew
     - corner case
   * - ``pane_expiry``
     - a participant's cancel that advances the pane and expires its own adds in the same slot, a 13-pane jump by its partial cancel, and a jump of 40 panes, after which the heavy-hitter slots are read
     - corner case (best effort at the top level)
   * - ``throughput``
     - packed frames at the minimum gap on both ports with the order table at 90% load (3,686 orders) and one cancel for every add, random order IDs, ``RELOCATIONS`` read after the preload and at the end
     - throughput target, review 10
   * - ``smoke_full``
     - ``smoke`` at full size
     - full-size build
   * - ``line_rate_full``
     - ``line_rate`` at full size
     - latency target at full size
   * - ``suspect``
     - one symbol made suspect by each cause of the specification (duplicate order ID, field mismatch, execution above the resting quantity, table full, overflow full, aggregate overflow, crossed beyond the grace), its alerts suppressed while the same participant alerts on clean symbols, then alerts again after its resynchronization
     - suspect and resynchronization
   * - ``level_subtract``
     - a cancel, an execution, a partial cancel and a replace that lower a level in the window by a quantity whose sum with the level passes 2^32 - 1, on each side, which make no symbol suspect, then a real aggregate overflow
     - aggregate overflow
   * - ``resync_replay``
     - a session in sequence is resynchronized and a retransmitted old add arrives before any live message, then live messages follow
     - session rules
   * - ``resync_loss``
     - a frame of a session in sequence is lost and the session is resynchronized before its next message, so its symbols stay quarantined until their own resynchronization
     - session rules
   * - ``resync_inflight``
     - one session on both ports with the second port a few frames behind, resynchronized with the start flag at its next number while copies of applied messages are still on their way, then live traffic on both ports. A session on both ports that loses a frame on both, goes gap-open and is resynchronized with the start flag above its next number, and a flag-clear resynchronization after an order read that left data bit 32 set
     - session rules, start number
   * - ``throughput_full``
     - ``throughput`` at full size (117,964 orders)
     - throughput target at full size
   * - ``apb_stress``
     - APB at its fastest legal rate while both ports carry traffic: writes each followed at once by a read of the same register, a commit and a second commit that is refused, ``STATUS`` read until the commit is applied at the next pane advance, table commands followed at once by ``STATUS``, ``TBL_STATUS`` and ``TBL_RDATA`` reads, interrupt enable, status and clear in consecutive transfers, counter reads, unmapped addresses and writes to read-only registers, then a random mix of these with idle gaps of 0 to 20 cycles. After a drain, counters read in the transfer after ``COUNTER_CLEAR``, a port register written in the transfer after its enable is set, and a table command refused while a symbol resynchronization waits for the scrubber
     - APB interface, register map, configuration commit
   * - ``pattern_spoof``
     - a spoofing episode and a layering episode with the trade on the bid and on the ask, each raising exactly one alert whose evidence beats are compared with the model
     - pattern classes, record evidence
   * - ``pattern_requote``
     - a market maker that requotes its bid at the touch 20 times after an ask fill, which raises nothing, and a replace that moves an order out of the layer distance, which counts
     - review S2
   * - ``pattern_steady``
     - a fill every half window for an hour of stream time, then a spoof that must fire in a new episode
     - review S1
   * - ``pattern_sets``
     - pairs built from the set hash to collide: five pairs in one set, eviction by earliest deadline and its tie, a way taken right after its episodes expire, and a window lengthened at an epoch in mid-episode, with pattern table reads
     - review S3, allocation
   * - ``pattern_resync``
     - a spoof across a gap, a suspect book and symbol resynchronizations, with no pattern alert while the symbol is excluded and the old episodes read as closed afterwards
     - review S4
   * - ``pattern_silence``
     - silences above 2^32 ns and just above the window inside an episode, which close it, and one just below the window, which does not
     - review S5
   * - ``pattern_limits``
     - pattern alerts held back by the rate limit and dropped on a full alert FIFO, counted and not raised again in their episodes, and the classes disabled and enabled again at an epoch
     - suppression of pattern alerts
   * - ``pattern_line_rate``
     - ``line_rate`` traffic with spoofing and layering mixed in, every alert against the model and the latency of every pattern alert measured
     - latency target for pattern alerts
   * - ``momentum_ramp``
     - up and down ramps of adds and a replace with exits short of and beyond the exit distance, each episode raising exactly one alert with its evidence beats, both directions of one pair, and a second episode of one direction after the first has closed
     - momentum class, record evidence, table 11
   * - ``momentum_narrow``
     - quotes that only narrow the spread with exits at and inside the old ask, which raise nothing, an ignition whose ask moves by exactly the distance, and a ramp on a book without an ask
     - review M1
   * - ``momentum_sets``
     - seven pairs built from the set hash: a spoofing episode beside drives that fill the momentum ways and evict by earliest deadline and its tie, the spoof still raised, an exit of an evicted pair, and an ignition in the full set, with both eviction counters read
     - review M2, allocation
   * - ``momentum_window``
     - a drive past one window from the start that changes nothing and an exit after it that fires, a drive after the deadline that opens a fresh episode, expiry, and drives and an exit at exactly one window and at the deadline
     - review M3
   * - ``momentum_scrub``
     - a way kept busy for about 21 s of stream time by up episodes opened one nanosecond past each deadline, with idle slots between the drives, while its down episode stays closed, then reopens fresh and fires, and three symbol resynchronizations, the first and third timed by live reads
     - review M4, scrubber bound
   * - ``momentum_resync``
     - ramps across a gap that quarantines one symbol and a duplicate add that makes another suspect, no change while excluded, and fresh episodes after the resynchronizations
     - momentum with suspect and quarantined symbols
   * - ``momentum_silence``
     - silences above 2^32 ns and just above the window after a ramp, which close it, and one just below the window, which does not
     - stream time for momentum
   * - ``momentum_limits``
     - the ignition window lengthened and shortened at an epoch in mid-episode, ``E`` saturated at the largest ``IGN_MIN`` with ``IGN_DRIVES`` 0, and the largest ``IGN_TICKS`` met exactly and missed by one tick at ``IGN_DRIVES`` 2
     - ignition settings, saturation of ``E``
   * - ``momentum_drives``
     - 65,540 drives of one bid replaced a tick up in packed frames, so that the drive count saturates at 65,535 and meets ``IGN_DRIVES`` 0xFFFF
     - saturation of the drive count
   * - ``momentum_alerts``
     - momentum alerts held back by the rate limit and dropped on a full alert FIFO, counted and not raised again, and the class disabled at an epoch while an episode passes, then enabled, after which a drive raises nothing and the next counted exit raises the episode
     - suppression of momentum alerts
   * - ``momentum_meet``
     - an execute that is a spoofing trade and a momentum exit, a replace that is a pull and a drive, drives and exits of one pair in consecutive slots, and five colliding pairs driving in consecutive slots with an evicted pair driving again at once
     - events that meet in both tables
   * - ``momentum_line_rate``
     - ``pattern_line_rate`` traffic with twelve ignitions on symbols of their own, each of which must raise exactly one momentum alert of its direction, every alert against the model and the latency of every momentum alert measured (the background traffic may make ignitions of its own)
     - latency target for momentum alerts
   * - ``momentum_edges``
     - a down ramp with exit bids one tick short of ``Rx - IGN_TICKS`` and exactly at it, a fired episode driven further and exited again, a drive between a fallen-back best and the peak that counts without moving ``K``, adds at the best before and inside an episode, and replaces of the only bid of its side
     - exit distance downward, drive rules, fired bit
   * - ``momentum_reuse``
     - three pairs of one momentum set, two of whose episodes expire unscrubbed, after which the second pair takes the lowest free way and not its old one, and ignites from it
     - allocation of a free way
   * - ``momentum_pending``
     - ``IGN_NS`` and ``IGN_TICKS`` committed but pending while drives and an exit use the active values, a drive that is the epoch slot and takes the new window, ``IGN_TICKS`` missed by one and met after the epoch, and an exit that is the epoch slot of a second commit
     - ignition settings at the epoch
   * - ``throttle_raise``
     - a participant raised at its fourth message in the window, climbing one level per hold-off to level 3 and extended there, its end passed and released, a trigger inside the hold-off after an end that changes nothing and a raise after it, a participant raised again from level 0, and a software set and a release
     - throttle levels and sweep
   * - ``throttle_smoke``, ``throttle_smoke_full``
     - the cases of ``throttle_raise`` on the last, the middle and the first participant, on the reduced and the full build
     - full-size build
   * - ``throttle_classes``
     - rate, pair, cancel and spoof each raised alone with ``THR_CLASS`` holding cancel, pair and spoof, so that the rate participant is not throttled and each raise carries its class, then at epochs rate in ``THR_CLASS`` but disabled in ``CLASS_ENABLE``, pair enabled but out of ``THR_CLASS``, and both enabled
     - trigger mask
   * - ``throttle_suspect``
     - a participant triggering on a symbol made suspect by a duplicate order ID and then on a clean symbol, one triggering on symbols quarantined by a gap, and both raised after the session and symbol resynchronizations
     - suspect and quarantined symbols
   * - ``replace_suspect``
     - replaces whose second book operation makes the symbol suspect, by a crossing beyond the grace and by an aggregate overflow, which raise no alert and no throttle, and two such replaces that pull an open spoofing episode, which stays unchanged
     - suspect flags after the event's own updates
   * - ``throttle_seed_switch``
     - eight busy participants over 16 symbols with the pair class in ``THR_CLASS``, hash seeds changed at an epoch, a pair abuser inside the padded window that raises pair alerts and no throttle, and the same abuser raised after the window while the busy participants stay at level 0, with targets of exactly one raise and of no raise and no command above level 0 for any busy participant
     - review T1
   * - ``throttle_caps``
     - two participants held at level 3 while the caps change at an epoch whose slot is a trigger, a refresh and a second one during its pass, an epoch that changes no cap, and the largest caps
     - review T2
   * - ``throttle_duration``
     - a participant raised under a duration of one hour, the duration lowered to one minute at an epoch, its second raise keeping the hour, and a participant raised after the epoch that alone ends after a minute of stream time
     - review T3
   * - ``throttle_guard``
     - a software release with a guard while the window still holds the abuse, triggers inside the guard that change nothing and one after it that raises, a set above the maximum level, a set out of range and a release of an open entry
     - review T4
   * - ``throttle_sweep``
     - the gateway stalled from the first raise, 15 raises, then a participant's end and another's raise a slot apart for the last FIFO entry, and four raises deferred on the full FIFO and resent after the stall
     - review T5, flow control
   * - ``throttle_limits``
     - raises under a rate-limit bucket of depth zero that suppresses every alert, then raises while a stalled record stream drops alerts on a full alert FIFO
     - triggers independent of the host side
   * - ``throttle_stall``
     - 40 participants raised and ended in four rounds while the gateway stalls for 1,000 cycles after every 8 beats, longer than a sweep pass, so that changes are deferred and resent
     - flow control
   * - ``throttle_release_all``
     - 20 raises behind a stalled gateway, a release-all and a refresh whose commands wait at the head of the full FIFO, a software set that finds no room, raises behind the waiting commands, and a second release-all before the sweep's pass, held until the first has entered the FIFO after the stall
     - release-all
   * - ``throttle_silence``
     - a raise and software sets with durations of one hour and 4,000 s, no message for 20,000 cycles with the entries read unchanged, then one jump of 3,700 s that ends the hour and not the 4,000 s
     - stream time for the throttle
   * - ``throttle_disabled``
     - triggers that do nothing while the throttle is disabled, a software set that ends and is released, the throttle enabled at an epoch, then disabled while two participants are held, whose triggers then extend nothing and whose ends are released, and a refresh while disabled
     - throttle enable
   * - ``throttle_settings``
     - every throttle setting changed at five epochs that a commit places in the middle of running streams: maximum levels 1, 0, 2, disabled and 3, classes, durations, hold-offs and caps
     - configuration at the epoch
   * - ``throttle_core_reset``
     - a core reset while the stalled gateway holds a command beat, an APB read in the first cycle after it, and the block set up again, after which the stream starts with a release-all and the caps and the participants are raised again
     - reset rule of the requirements
   * - ``throttle_table``
     - table 12 read for entries at levels 1 to 3, set by software, released by a set, never raised and out of range, 24 reads of two entries while one participant triggers around them, each response read as soon as the command is done, and reads after the ends and after a release-all
     - table read
   * - ``throttle_line_rate``
     - a warm-up in which every participant raises its one rate alert, then ``line_rate`` traffic with ``RATE_ON`` 0, so that every accepted event is a trigger, and a pair alert at the end of every hot burst, with the gateway steady, every raise timed and no message lost
     - throttle latency target, alert latency target

Cover points
------------

Each cover point is an SVA cover property of the checker ``vq_top_cover``,
bound into ``vq_top``, or, where the design keeps no trace of the case, a
cover property or covergroup of the testbench. All are counted by
``make coverage`` over the top-level tests that it runs (the code coverage
chapter describes the measurement). A hit counts only in a test that
passes. The hits below are the sums over those tests of the clock cycles in
which each property holds, so a frame variant seen in ``vq_top`` counts once
for each payload beat. The testbench's frame points count frames, and its
alert position cross counts alert records. The model's counters in the checker's output confirm the count of each
cause.

.. list-table::
   :header-rows: 1
   :widths: 34 36 18 12

   * - Cover point
     - Properties
     - Tests
     - Hits
   * - every frame drop cause
     - ``c_drop_disabled``, ``c_drop_runt``, ``c_drop_not_ip_udp``,
       ``c_drop_ip_checksum``, ``c_drop_fragment``, ``c_drop_oversize``,
       ``c_drop_filtered``
     - ``errors``, ``core_reset``
     - 4, 1, 4, 5, 2, 1, 3
   * - ``NOT_READY``
     - ``c_drop_not_ready``
     - ``core_reset_frame``
     - 2
   * - every end-of-frame count
     - ``c_frame_udp_checksum``, ``c_frame_error``, ``c_frame_length``,
       ``c_frame_partial``
     - ``errors``
     - 2, 1, 3, 2
   * - accepted variants: VLAN tag, IPv4 options, UDP checksum zero
     - ``c_frame_vlan``, ``c_frame_ip_options``, ``c_frame_udp_checksum_zero``
     - ``errors``
     - 5,944, 628, 36
   * - accepted variants: padding, empty payload
     - ``c_frame_padding``, ``c_frame_empty_payload``
     - ``errors``
     - 2, 1
   * - payload at byte 2 and byte 6 of a beat, each port
     - ``c_payload_lane2_port0``, ``c_payload_lane6_port0``,
       ``c_payload_lane2_port1``, ``c_payload_lane6_port1``
     - ``line_rate``, ``errors``
     - 54,613, 6,316, 53,543, 5,492
   * - ``FIFO_FULL`` and ``PORT_RESET``
     - ``c_drop_fifo_full``, ``c_drop_port_reset``
     - ``errors``, ``port_reset``
     - 101, 2
   * - every message reject cause
     - ``c_reject_crc`` and one property for each of the other 13 causes
     - ``errors``, ``stash``
     - 4 to 37 each
   * - gap, duplicate on each port, replay
     - ``c_gap``, ``c_duplicate_port0``, ``c_duplicate_port1``, ``c_replay``
     - ``errors``, ``dual_loss``
     - 42, 118, 193, 9
   * - pane advance by 1, by 13, and restart by 16 or more
     - ``c_pane_step_1``, ``c_pane_step_13``, ``c_pane_restart_16``
     - ``pane_expiry``, ``silence``
     - 75, 1, 6
   * - an event, and a cancel, in the slot that expires its own pane
     - ``c_event_expires_own_pane``, ``c_cancel_expires_own_pane``
     - ``pane_expiry``
     - 159, 36
   * - epoch with thresholds alone, a new window length, new seeds
     - ``c_epoch_thresholds``, ``c_epoch_window``, ``c_epoch_seeds``
     - ``reconfig``, ``seed_switch``, ``silence``
     - 2, 1, 2
   * - hash-seed switch in mid-stream
     - ``c_seed_switch_mid_stream``
     - ``seed_switch``
     - 2
   * - commit while pending
     - ``c_commit_while_pending``
     - ``reconfig``
     - 1
   * - alert at each of the 46 positions of a frame, both ports
     - ``c_alert_frame_position``, a cross of port and position with 92
       bins
     - ``line_rate``, ``errors``
     - every bin, 176 alerts
   * - statistics record dropped, alert record dropped
     - ``c_stats_dropped``, ``c_alert_dropped``
     - ``backpressure``
     - 3, 7
   * - ``TABLE_FULL``, the ``STASH_FULL`` interrupt, and an add that meets a
       full stash
     - ``c_reject_table_full``, ``c_stash_full``, ``c_insert_stash_full``
     - ``stash``
     - 9, 2, 9
   * - ``OVERFLOW_FULL``, re-centering, a replace beyond the window
     - ``c_overflow_full``, ``c_recenter``, ``c_replace_beyond_window``
     - ``replace_window``
     - 9, 2,659, 37
   * - crossed book beyond the grace, healed within it, and made by a gap
     - ``c_crossed_beyond_grace``, ``c_crossed_healed_within_grace``,
       ``c_crossed_by_gap``
     - ``crossed``
     - 4, 1, 5
   * - frame in the first cycle after a port reset, each port
     - ``c_port0_frame_after_reset``, ``c_port1_frame_after_reset``
     - ``port_reset``
     - 1, 1
   * - APB access in the first cycle after a core reset, and during the sweep
     - ``c_apb_after_core_reset``, ``c_apb_during_sweep``
     - ``core_reset``
     - 2, 2,118
   * - frame in progress at a core reset
     - ``c_frame_at_core_reset``
     - ``core_reset_frame``
     - 15
   * - episode steps: open, extend, restart past the window, pull counted,
       pull that withdraws nothing, pull without an episode, spoof, layer,
       expiry, closed by a generation
     - ``c_pattern_open``, ``c_pattern_extend``,
       ``c_pattern_restart_past_window``, ``c_pattern_pull_counted``,
       ``c_pattern_pull_nothing``, ``c_pattern_pull_no_episode``,
       ``c_pattern_spoof``, ``c_pattern_layer``, ``c_pattern_expiry``,
       ``c_pattern_closed_by_generation``
     - the ``pattern_`` tests
     - 2,172, 5,732, 2,400, 417, 1,235, 10,027, 60, 27, 108, 3
   * - allocation: own way, lowest free way, free way not yet scrubbed,
       eviction, eviction tie
     - ``c_pattern_own_way``, ``c_pattern_lowest_free``,
       ``c_pattern_free_unscrubbed``, ``c_pattern_eviction``,
       ``c_pattern_eviction_tie``
     - ``pattern_sets``, ``pattern_line_rate``
     - 8,251, 1,651, 2, 521, 30
   * - the tracker's forwarding: from the update ahead, from the write at
       each of stages 3 to 6, from the scrubber, to a read, in the totals
       and in the fired bits
     - ``c_pattern_forward_update``, ``c_pattern_forward_write_3`` to
       ``_6``, ``c_pattern_forward_scrub``, ``c_pattern_forward_read``,
       ``c_pattern_forward_totals``, ``c_pattern_forward_fired``
     - the ``pattern_`` tests
     - 327, 1,434, 708, 679, 701, 1,472, 30, 387, 149
   * - the spoofing table's forwarding distance: the nearest access to the
       same set one, two, three, four and five slots ahead
     - ``c_pattern_forward_distance_1`` to ``_5``
     - the ``pattern_`` tests
     - hit, count not recorded
   * - momentum episode steps: open, extend, drive past one window from the
       start, counted exit, exit without an open episode, exit without an
       exit reference, exit short of the distance, momentum raised, counted
       exit on an episode that has fired
     - ``c_momentum_open``, ``c_momentum_extend``,
       ``c_momentum_late_drive``, ``c_momentum_exit_counted``,
       ``c_momentum_exit_no_episode``, ``c_momentum_exit_no_reference``,
       ``c_momentum_exit_short``, ``c_momentum_fired``,
       ``c_momentum_fired_blocks``
     - the ``momentum_`` tests
     - hit, counts not recorded
   * - saturation of the drive count and of the exit quantity
     - ``c_momentum_drives_saturate``, ``c_momentum_exited_saturates``
     - ``momentum_drives``, ``momentum_limits``
     - hit, counts not recorded
   * - momentum allocation: own way, lowest free way, eviction, eviction tie
     - ``c_momentum_own_way``, ``c_momentum_lowest_free``,
       ``c_momentum_eviction``, ``c_momentum_eviction_tie``
     - ``momentum_sets``, ``momentum_meet``
     - hit, counts not recorded
   * - the momentum table's forwarding: distance of one to five slots on the
       same set, in the totals and in the fired bits
     - ``c_momentum_forward_distance_1`` to ``_5``,
       ``c_momentum_forward_totals``, ``c_momentum_forward_fired``
     - ``momentum_meet``, ``momentum_line_rate``
     - hit, counts not recorded
   * - a throttle beat held by the gateway when a core reset is asserted, and
       a beat held with at least as many cycles of stall ahead as the
       throttle table has entries
     - ``c_gateway_held_at_reset``, ``c_gateway_long_stall``
     - ``throttle_core_reset``, ``throttle_stall``, ``throttle_sweep``,
       ``throttle_release_all``
     - 1, 17
   * - each row of the throttle level table: a raise from level 0 or an ended
       entry, a trigger in the hold-off from level 0 or an ended entry,
       a climb (to level 3), a trigger at the maximum level or in the
       hold-off, an end extended or kept, a maximum level of 0
     - ``c_thr_row_open_raise``, ``c_thr_row_ended_raise``,
       ``c_thr_row_open_hold``, ``c_thr_row_ended_hold``,
       ``c_thr_row_climb``, ``c_thr_row_climb_to_3``,
       ``c_thr_row_at_max``, ``c_thr_row_in_hold``,
       ``c_thr_row_end_extended``, ``c_thr_row_end_kept``,
       ``c_thr_max_level_zero``
     - ``throttle_raise``, ``throttle_settings``, ``test-throttle``
     - hit, counts in the coverage report
   * - each throttle command kind, a set to level 0 and of a participant out of
       range, caps at a configuration load, a trigger while disabled
     - ``c_thr_command_release_all``, ``c_thr_command_caps``,
       ``c_thr_command_raise``, ``c_thr_command_release``,
       ``c_thr_command_set``, ``c_thr_command_set_zero``,
       ``c_thr_command_resend``, ``c_thr_set_out_of_range``,
       ``c_thr_caps_at_load``, ``c_thr_trigger_disabled``
     - ``throttle_*``, ``test-throttle``
     - hit, counts in the coverage report
   * - deferral of a raise, a release and a set, a resend of a deferred entry
       and of a held one, a full queue, a refresh without room, a held
       beat
     - ``c_thr_deferred_raise``, ``c_thr_deferred_release``,
       ``c_thr_deferred_set``, ``c_thr_resend_deferred``,
       ``c_thr_resend_held``, ``c_thr_queue_full``,
       ``c_thr_refresh_no_room``, ``c_thr_stream_held``
     - ``throttle_sweep``, ``throttle_stall``, ``test-throttle``
     - hit, counts in the coverage report
   * - the throttle table's forwarding from one to six slots ahead
     - ``c_thr_forward_1`` to ``_6``
     - ``throttle_line_rate``, ``test-throttle``
     - hit, counts in the coverage report
   * - head-of-line waits of a release-all, of caps and of both, a merged caps
       command, a release-all held by the pass or by the wait, the end
       of its pass, the rewrite of cleared entries, a refresh pass and
       its restart
     - ``c_thr_head_of_line``, ``c_thr_release_waits``, ``c_thr_caps_waits``,
       ``c_thr_both_wait``, ``c_thr_caps_merged``,
       ``c_thr_release_all_held``, ``c_thr_release_held_by_wait``,
       ``c_thr_release_pass_done``, ``c_thr_release_all_rewrite``,
       ``c_thr_refresh_resend``, ``c_thr_refresh_restart``
     - ``throttle_release_all``, ``throttle_caps``, ``test-throttle``, ``test-
       throttle-limits``
     - hit, counts in the coverage report
   * - the throttle requests that meet: two triggers, a trigger and a set
       either way, a read after a trigger, the sweep beside a trigger,
       caps at a load that triggers, a release-all and a caps command
       with no room
     - ``c_thr_meet_triggers``, ``c_thr_meet_trigger_set``,
       ``c_thr_meet_set_trigger``, ``c_thr_meet_read_trigger``,
       ``c_thr_meet_sweep_trigger``, ``c_thr_meet_caps_trigger``,
       ``c_thr_meet_full_release_all``, ``c_thr_meet_full_caps``
     - ``throttle_table``, ``throttle_caps``, ``test-throttle``
     - hit, counts in the coverage report

The run of ``make coverage`` that the code coverage chapter reports hit
every property of the table, 176 in all. The counts of the earlier rows
come from a run before the latest momentum tests and testbench changes, and
those of the momentum and throttle rows were not copied into it. The
throttle controller's cover points are bound into the controller, so both
its unit test and the top-level tests count them.

The frame drop causes are covered by cause. Their variants (EtherType,
version, IHL and protocol, fragment by flag and by offset, filter by MAC,
address and port) are one count each and are checked by the model comparison
of ``errors`` alone. Padding, an empty payload and an alert's position in its
frame leave no mark in the design, so the testbench counts them. Their hits
above were measured over ``errors`` and ``line_rate`` alone, with
``make coverage-report``, and not in a whole ``make coverage`` run.
``line_rate`` places a burst's last message at a different position in every
frame and hits all 92 bins by itself with its 121 alerts. In ``errors`` the
empty frame is padded to the Ethernet minimum of 60 bytes, so it counts as
padding too.

A cancel whose own slot advances the pane is the requirements' case of a
cancel in the same cycle as the expiry of its counter's pane, because the
window bank brings the participant's word up to the new pane in the access
that counts the cancel. A replace beyond the window is a replace whose new
price lies 256 ticks or more from its side's best price before it, and so
outside any window that holds the touch. A crossed book made by a gap is an
accepted operation that leaves a quarantined symbol crossed.

Limits of the checks
--------------------

The model does not place orders in ways and the stash. ``TABLE_FULL`` and the
``STASH_FULL`` interrupt are compared against the bounds of the
specification, and where an add is left free the design's outcome is taken
from the next ``TABLE_FULL`` read. The ``stash`` test builds its keys with the
way hashes so that its refusals are fixed and its one free add is read
alone. ``RELOCATIONS`` is reported and not compared. The throughput tests
fail when an add is refused or when fewer than 10% of the adds after the
preload relocate. Heavy-hitter records and reads are compared bit-exact with
the stored ranks and the re-rank sweep of the tracker chapter. Port counters of a frame cut by a port reset
are accepted within the range that the specification allows, and so is the
split between ``FIFO_FULL`` and ``PORT_RESET`` of the messages missing from a
run longer than the message FIFO. *Top-level test harness* gives the cases in
which the counts around a port reset are exact, and the bound on ``tready``
after it, which the specification leaves open.

Results
-------

Every test below passes in ``make test``, with the simulator on the reduced
build, and ``smoke_full``, ``line_rate_full`` and ``throughput_full`` on the
full build. The latency figures count core cycles from the last byte of a
message at the MAC interface to the first beat of its alert record. Alerts
that wait behind more than the specified burst of queued alerts are not held
to the limit, and the checker says how many there were. Every figure is
from one run of ``make test`` on the present RTL.

========================  ======  ==============================================================
Test                      Result  Measured
========================  ======  ==============================================================
``registers``             pass
``smoke``                 pass    alert latency 61 cycles
``clean``                 pass    42 alerts, worst latency 72 cycles
``errors``                pass    55 alerts, worst latency 71 cycles
``dual_loss``             pass    gaps and duplicates on both ports counted as the model does
``silence``               pass    37 alerts, worst latency 71 cycles
``port_reset``            pass    23 alerts, worst latency 68 cycles
``core_reset``            pass    worst latency 72 cycles
``core_reset_frame``      pass    13 alerts, worst latency 62 cycles
``core_reset_slow_sink``  pass    32 alert, 9 pane and 287 heavy-hitter records, a pane record
                                  cut by the reset, worst latency 77 cycles
``line_rate``             pass    121 alerts, worst latency 63 cycles, no message lost
``backpressure``          pass    49 alert, 32 pane and 1,007 heavy-hitter records checked,
                                  worst latency 81 cycles over 41 alerts
``reconfig``              pass    51 alerts, worst latency 79 cycles
``seed_switch``           pass    48 alerts, worst latency 85 cycles over the 30 held to the
                                  limit
``crossed``               pass    no alert record, every counter and read as the model gives
``replace_window``        pass    5 alerts, ``OVERFLOW_FULL`` and the overflow reads as the
                                  model gives
``stash``                 pass    9 adds refused by the bounds, the one free add accepted,
                                  ``STASH_FULL`` set twice, one ``STALE_ORDER``
``pane_expiry``           pass
``throughput``            pass    12,886 messages, none lost or reordered, no ``TABLE_FULL``,
                                  923 relocations for the 4,600 adds after the preload (20.1%)
``smoke_full``            pass    alert latency 61 cycles
``line_rate_full``        pass    119 alerts, worst latency 62 cycles, no message lost
``suspect``               pass    19 alerts, worst latency 79 cycles over the 16 held to the
                                  limit
``resync_replay``         pass    2 alerts, every counter as the model gives
``resync_loss``           pass    1 alert, every counter as the model gives
``throughput_full``       pass    127,164 messages, none lost or reordered, no ``TABLE_FULL``,
                                  530 relocations for the 4,600 adds after the preload (11.5%)
``resync_inflight``       pass    10 alerts, worst latency 68 cycles, late copies counted as
                                  duplicates
``apb_stress``            pass    8,091 transfers, 7,701 back to back, no wait cycle, 930 live
                                  reads as the model gives
``pattern_spoof``         pass    4 alerts, one for each class and trade side, evidence beats as
                                  the model gives, worst latency 61 cycles
``pattern_requote``       pass    nothing raised by 20 requotes, 1 alert for the replace out of
                                  the distance
``pattern_steady``        pass    2 alerts, the second an hour of stream time after the first
``pattern_sets``          pass    1 alert, 3 evictions and every pattern table read as the model
                                  gives
``pattern_resync``        pass    2 alerts after the resynchronizations, none while excluded
``pattern_silence``       pass    1 alert, for the silence just below the window
``pattern_limits``        pass    11 alerts, suppressed and dropped pattern alerts counted and
                                  not raised again
``pattern_line_rate``     pass    48 pattern alerts, worst latency 63 cycles, no message lost
``momentum_ramp``         pass    4 alerts, one per episode and direction, evidence beats and
                                  table 11 as the model gives
``momentum_narrow``       pass    nothing raised by the narrowing quotes or without an ask, 1
                                  alert where the ask moved
``momentum_sets``         pass    1 spoof alert beside 2 momentum evictions, 1 momentum alert in
                                  the full set
``momentum_window``       pass    2 alerts, the drive past one window and the expired episode
                                  changing nothing
``momentum_scrub``        pass    1 alert from the reopened direction, and the third symbol
                                  resynchronization done 270 cycles after its write against 58
                                  for the first
``momentum_resync``       pass    2 alerts after the resynchronizations, none while excluded
``momentum_silence``      pass    1 alert, for the silence just below the window
``momentum_limits``       pass    3 alerts: the lengthened window, saturated E and the largest
                                  IGN_TICKS
``momentum_drives``       pass    1 alert at a drive count of 65,535 after 65,540 drives
``momentum_alerts``       pass    10 alert records, suppressed and dropped momentum alerts
                                  counted and not raised again
``momentum_meet``         pass    2 spoof and 4 momentum alerts, 2 momentum evictions
``momentum_line_rate``    pass    12 momentum and 40 pattern alerts, worst momentum latency 67
                                  cycles, no message lost
========================  ======  ==============================================================

Three tests run the scenarios of ``momentum_line_rate``, ``seed_switch`` and
``core_reset_frame`` on seeds 1003, 1013 and 1001, which reach cases that the
first seeds miss.

=====================================  ======  =========================================================
Test                                   Result  Measured
=====================================  ======  =========================================================
``momentum_line_rate_background``      pass    13 momentum alerts, one per leader and one from an
                                               ignition in the background traffic, worst momentum
                                               latency 68 cycles
``seed_switch_burst``                  pass    50 alert records, 10 dropped on a full alert FIFO after
                                               the seed switch, each with 8 earlier records holding
                                               entries at its queue cycle, 44 cycles after its merge
``core_reset_frame_inflight``          pass    20 alert records, 2 lost at the core reset from events
                                               merged 11 and 53 cycles before it, the first cut after
                                               8 beats
=====================================  ======  =========================================================

The reset, book and suppression cases below run on the reduced build, and
``power_up_full`` on the full build.

=====================================  ======  =========================================================
Test                                   Result  Measured
=====================================  ======  =========================================================
``power_up_2`` to ``power_up_12``      pass    every counter zero and no assertion after a core reset of
                                               2 to 12 cycles from a random state
``power_up_late_12``, ``_late_40``     pass    the same with the core clock started one cycle before
                                               the release
``power_up_stopped_12``                pass    the same with the core clock started 8 cycles after the
                                               release
``power_up_full``                      pass    the same on the full build
``resync_order_key``                   pass    20 cases, each event of the key after a resynchronization
                                               as the model gives
``port_reset_paused``                  pass    ``tready`` high after each flush under the pause, 4
                                               messages read and the rest under ``PORT_RESET``
``port_reset_frame_end``               pass    every frame taken whole before the reset counted with its
                                               causes, every message read or counted
``core_reset_frame_end``               pass    ``NOT_READY`` 1 for the frame ending during the reset
``core_reset_frame_sweep``             pass    62 cases, ``NOT_READY`` 1 for a fall from 0.1 to 2.9 MAC
                                               cycles before the last beat, no count for a fall after
                                               it, the next message index as the model gives
``core_reset_frame_sweep_disabled``    pass    the same cases on a disabled port with ``DISABLED`` 1
``core_reset_frame_start``             pass    90 cases, ``NOT_READY`` 1 for a first beat from 0.9 MAC
                                               cycles before the fall to 0.9 after it, ``DISABLED`` 1
                                               from 1.1 to 3.9 after it, no message index taken
``core_reset_port_reset``              pass    8 cases, ``DISABLED`` and ``NOT_READY`` 0 for a port
                                               reset during the core reset and 0.7 or 0.8 MAC cycles
                                               after its release, ``DISABLED`` 1 for one 3.7 or 3.5
                                               cycles after it
``level_subtract``                     pass    no ``AGG_OVERFLOW`` for 10 lowering operations, one for
                                               the real overflow at the end
``replace_suspect``                    pass    4 alerts and 4 raises, none for the 4 replaces made
                                               suspect by their second operation
=====================================  ======  =========================================================

The throttle tests, on the reduced build but for ``throttle_smoke_full``. The
throttle latency is held to 120 cycles only while the gateway takes every beat.

========================  ======  =============================================================
Test                      Result  Measured
========================  ======  =============================================================
``throttle_raise``        pass    8 raises, 3 releases, 2 sets, worst throttle latency 69
                                  cycles
``throttle_smoke``        pass    8 raises, worst throttle latency 69 cycles
``throttle_smoke_full``   pass    8 raises, worst throttle latency 69 cycles
``throttle_classes``      pass    5 raises, each with its class, gateway random
``throttle_suspect``      pass    3 raises, none on a suspect or quarantined symbol
``throttle_seed_switch``  pass    1 raise, of the pair abuser after the padded window, none of
                                  the busy participants
``throttle_caps``         pass    6 caps commands, 7 raises, 5 resends of the refresh pass
``throttle_duration``     pass    3 raises, the second raise's end kept by the longer first
``throttle_guard``        pass    2 raises and 3 sets, no raise before the guard
``throttle_sweep``        pass    16 raises, 9 changes deferred and 9 resends
``throttle_limits``       pass    28 raises, worst throttle latency 69 cycles behind a stalled
                                  DMA stream
``throttle_stall``        pass    41 raises, 330 changes deferred, 55 resends
``throttle_release_all``  pass    3 release-alls, the second held until the first had entered
                                  the FIFO and a pass had passed, 11 changes deferred
``throttle_silence``      pass    1 raise after a silence of over an hour and one jump
``throttle_disabled``     pass    2 raises, none while disabled
``throttle_settings``     pass    104 raises and 4 caps commands over five epochs
``throttle_core_reset``   pass    2 release-alls and 2 caps commands, 10 changes deferred, a
                                  beat held at the reset
``throttle_table``        pass    24 live reads of the throttle table, every word as the model
                                  gives
``throttle_line_rate``    pass    3,472 raises, worst throttle latency 71 cycles, alert latency
                                  80 cycles over 375 alerts, no message lost
========================  ======  =============================================================

The third symbol resynchronization of ``momentum_scrub`` is written as soon
as the second is seen done, so it waits for both scrubbers to finish a pass
after the second. The order table's pass of ``BUCKETS + 1`` idle slots (257 on
the reduced build) outlasts the tracker's two passes of 64 sets, so the 212
cycles measured beyond the command's own latency are bounded by the order
table, and the tracker's bound of 128 idle slots cannot be seen apart from it
at the ports. The tracker's own bound, a write to every set within 64 idle
slots (reduced), is watched inside the tracker in every top-level run, and
``momentum_scrub`` reaches 63.

In ``stash`` 80 adds are accepted and 8 refused, then 8 accepted and 1
refused after 8 cancels, as the shared buckets fix. The relocating share of
``throughput`` and ``throughput_full`` is the design's ``RELOCATIONS`` over
the adds accepted between the read after the preload and the last read.

Unit tests
----------

A unit test drives one unit at its own ports from a module-based testbench
and checks it against a reference of its own, written from the
specification. The units with a chapter describe their tests there. The
table lists the unit tests that have none.

=========================  ======  ============================================================
Target                     Result  Runs
=========================  ======  ============================================================
``test-throttle``          pass    Directed cases at 8 and 16 entries, random traffic over 8,
                                   16 and 256 entries with the gateway taking every beat,
                                   taking beats at random and stalling for up to 3,000
                                   cycles, core resets in mid-traffic with a beat held, and
                                   the reset case from a random start state, each on a fixed
                                   seed
``test-throttle-limits``   pass    Durations and hold-offs of over an hour, twelve rounds of
                                   refreshes, cap changes and release-alls given only while
                                   ``release_ready_o`` is high, behind a gateway that opens
                                   for four cycles every third round, and a trigger in the
                                   first cycle after the initialization sweep
=========================  ======  ============================================================

The throttle testbench applies every slot to a reference table of entries
in slot order and checks the stream per participant. Commands of one
participant must follow its level changes in order, with changes missing
only where they were deferred, and a resend must carry a level that the
entry held after its last command. A release at the end may be missing only
where a later update of the entry came within one sweep pass of free slots
after the end. After the stream drains, the last command of every
participant must carry its level, and ``THR_DEFERRED`` must equal the level
changes applied less the raise, release and set commands sent. Table reads
are compared exactly except for the deferred bit. A trigger while the
throttle is disabled is not a free slot.

Every refresh and every load that changes a cap is a caps event, and the
testbench splits the events into runs, one run to each caps beat, which must
carry the caps of the last event of its run. An event may join the run
before it only while that run's command can still be waiting: its beat not
yet taken at the event's slot, and the gateway not having taken every beat
since well before the previous event. An event must join when the command
cannot yet have entered the FIFO, which is while the beat 16 positions ahead
of it has not been taken. A caps beat comes after the first event of its
run. A raise or set lies on the same side of each caps beat as its slot lies
of the first event of the beat's run. The ports do not show when a waiting
caps command entered the FIFO, so identical caps events can often be split
in more than one way. The testbench keeps every split and passes the run
when one of them puts every raise and set on its side of every caps beat.

The testbench gives a release-all only while ``release_ready_o`` is high, and
it fails the run when ``release_ready_o`` rises after a software release-all
before the beat 16 positions ahead of that release-all's beat has been taken,
before one whole pass of free slots after it, or stays low once both are
over. After a core reset ``release_ready_o`` must be high without a software
release-all. With ``+early`` the reset case triggers in the first cycle in
which ``init_done_o`` is high, and that trigger must raise its participant.
