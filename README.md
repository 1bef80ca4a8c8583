# Voltaic-QSD

Voltaic-QSD is an in-line quote-stuffing and order-abuse surveillance engine
for an exchange's drop-copy network. It takes two 25GbE feeds of 32-byte
order events in Ethernet/IPv4/UDP frames, keeps the live orders and a
full-depth book per symbol, counts every participant and participant-symbol
pair over sliding windows, follows spoofing, layering and momentum-ignition
episodes per participant and symbol, writes alert records to a host DMA
stream, and tells the exchange's order gateway which participants to slow.

```
            MAC clock            |                         core clock, 575 MHz
 mac0 AXIS -> ingest -> FIFO ====|=> decode --\
                                 |            merge -> validate -> sequencer -> order table -> book
 mac1 AXIS -> ingest -> FIFO ====|=> decode --/                                                  |
                                 |   participant directory <-----------------------------------------+
                                 |        |                                                          |
                                 |   sketch -> alert engine -> alert/statistics FIFOs -> DMA AXIS    |
                                 |        |      ^    |       ^                                      |
                                 |        |      |    |       +-- heavy hitters <--+                 |
                                 |        +------|----|----------------------------+                 |
                                 |               |    +-> throttle controller -> command FIFO        |
                                 |               |        -> gateway AXIS                            |
                                 |   pattern tracker <-----------------------------------------------+
                                 |   APB -> control and status (registers, configuration, counters, interrupts)
```

## Features

- Two AXI4-Stream MAC ports at 390.625 MHz with Ethernet, optional VLAN,
  IPv4 with options and UDP checks, cut-through message delivery and a
  per-message CRC-16.
- One ordered pipeline of slots in the core clock, one event a cycle.
- Sequencing of 64 sessions with gap, duplicate and replay detection,
  symbol quarantine, and session resynchronization at a given start number
  for sessions carried on both ports.
- Order table of 128K entries (4-way cuckoo hash, buckets of 4, 64-entry
  stash, background relocation with a stated bound on its wait).
- Book per symbol and side: a 256-tick window and 32 overflow levels, best
  prices after every event.
- Windowed counters for 4,096 participants and a 4 x 4,096 count-min sketch
  with conservative update, 16 panes per window.
- 256 heavy-hitter slots, five rate alert classes with hysteresis and a rate
  limit per participant.
- Spoofing and layering detection: episodes per participant, symbol and
  trade side in a 4-way pair table of 2,048 sets, two pattern alert classes
  tested by cross-multiplication, and the episode's evidence in the alert
  record.
- Momentum ignition detection: episodes per participant, symbol and
  direction in a second 4-way pair table of 2,048 sets, drives measured
  against the best price before each event, exits against the exit side's
  own best at the opening, one alert class tested without a divide, and the
  episode's evidence in the alert record.
- Throttle output to the order gateway: a level from 0 to 3 per
  participant in a table of 4,096 entries, raised by the classes chosen in
  `THR_CLASS`, with a hold-off between raises, an end that only moves
  later, a sweep that releases ended throttles, software set, release-all
  and refresh commands ordered with events, and a 64-bit command stream with
  sequence numbers, a FIFO of 16 commands and deferral that never stalls
  events.
- APB4 registers, shadowed configuration switched at a pane boundary,
  counters for every drop and reject cause, and interrupts.

## Release

Main holds release 1.0 and the first three additions of the later work:
spoofing and layering detection, momentum ignition and the throttle output
to the order gateway (`VERSION` 0x00010300). The throttle output is complete
in the specification, the RTL, the reference model, the unit and top-level
tests, the cover points, the bounded proof and the planted faults. The
whole reduced `vq_top`, the layout sign-off, passes layout at both corners
with its routed netlist proved equal to the RTL, and its synthesized netlist
passes the top-level test `smoke` and leaves reset with every control output
known. At full size every unit and the whole `vq_top`, timed from the unit
netlists, meet 575 MHz. The tracker's proof, which reaches four slots after
the sweep, not five, is listed under the known issues.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, with `vq_full.f` and `vq_reduced.f` for the two sizes |
| `dv/` | unit testbenches, the top-level testbench, the reference model, cover points, formal proofs, protocol models and planted faults |
| `doc/` | the interface specification, microarchitecture chapters, design review, test plan and synthesis notes |
| `syn/` | constraints, synthesis and layout targets, layout configuration |
| `sw/` | the C register header |
| `tools/` | the tool commands and versions |

## Use

```
make ci
```

`make ci` runs what CI runs: the jobs of `make lint`, `make test`, `make
elab`, `make formal`, `make mutants` and `make coverage` in one pool of `JOBS`
jobs (the number of cores by default), the longest first, and then the
results of each target in that order. Each target also runs alone, and `make
lint test elab formal mutants coverage` runs them one after another.

`make lint` runs Verilator and slang on both builds and Verilator on the
netlist reset bench over the reduced build, `make test` runs every
unit and top-level test in the simulator, `make elab` checks the whole
design for latches, loops and undriven or multiply driven nets, `make formal`
runs the SymbiYosys proofs, and `make mutants` runs the planted faults of
`dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy)
against their tests. `make coverage` reruns the unit and top-level test
targets under Verilator (`SIM=verilator`), except those that
`dv/coverage/coverage.mk` leaves out with their reasons, reports line and
branch coverage of the RTL, and counts the hits of every cover point of the
test plan. The tools that run each step are listed in the Tools document
in `tools/`.

Protocol models (`make model`, Rumur), synthesis and layout run outside
CI. `make synth` synthesizes each unit at full size and then builds
the whole design from the units' netlists, because a flat run needs more
than 24 GB. The reduced build is laid out whole, which is the sign-off,
because only the whole layout times the paths between units. `make pnr
PNR_TOP=<unit>` takes one unit top of `rtl/vq_reduced.f` through
synthesis, layout at both corners and the sign-off checks with
`syn/config.mk` and the constraints in `syn/vq_top.sdc`, for each of
`vq_port`, `vq_front`, `vq_sequencer`, `vq_order_table`, `vq_book`,
`vq_pdir`, `vq_sketch`, `vq_heavy`, `vq_pattern`, `vq_alert`, `vq_csr` and
`vq_throttle`, as a quicker check of one unit.
From the clock tree on, each corner is timed in a mode of its own, in which
the port clocks take that corner's tree latency. `make pnr` without
`PNR_TOP` takes the whole reduced `vq_top`. `make pnr-gates` and
`make pnr-reset` run the synthesized netlist of the whole reduced `vq_top`
in the top-level test `smoke` and through reset from unknown values.
The chapter Synthesis and layout of the documentation describes both.

## Results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| alert latency, last byte at the MAC to first DMA beat, packed frames at line rate on both ports | 120 core cycles | 63 worst reduced, 62 full | `make test-top-line_rate`, `make test-top-line_rate_full` |
| latency of spoofing and layering alerts in line-rate traffic | 120 core cycles | 63 worst, 48 pattern alerts | `make test-top-pattern_line_rate` |
| latency of momentum alerts in line-rate traffic with spoofing and layering mixed in | 120 core cycles | 67 worst, 12 momentum alerts among 52 | `make test-top-momentum_line_rate` |
| alert latency with DMA backpressure and statistics records | 120 core cycles | 81 worst | `make test-top-backpressure` |
| throttle latency, last byte at the MAC to first beat of the command, line rate on both ports with every event a trigger, gateway taking every beat | 120 core cycles | 71 worst over 3,472 raises, alert latency 80 worst over 375 alerts, no message lost | `make test-top-throttle_line_rate` |
| the same on the full build | 120 core cycles | 69 worst over 8 raises | `make test-top-throttle_smoke_full` |
| throttle cases of the design review (T1 to T5), each participant's commands, every table read and counter against the model | pass | pass | `make test-top-throttle_seed_switch`, `_caps`, `_duration`, `_guard`, `_sweep` and the other 14 `test-top-throttle_*` |
| throttle controller against an independent reference: every forwarding distance, the sweep meeting triggers, the FIFO full, head-of-line waits, durations over an hour | pass | pass, 13 simulations | `make test-throttle`, `make test-throttle-limits` |
| events lost or reordered at line rate on both ports, table at 90% load, reduced build (3,686 orders) | none | none in 12,886 messages, 20.1% of adds relocating (923 of 4,600) | `make test-top-throughput` |
| the same on the full build (117,964 orders) | none | none in 127,164 messages, 11.5% of adds relocating (530 of 4,600) | `make test-top-throughput_full` |
| wait of a stash entry for its relocation step, and steps of one relocation | at most 128 idle slots and 13 steps (specification) | 3 idle slots and 7 steps (reduced), 1 and 9 (full) | `make test-top-throughput`, `make test-top-throughput_full` |
| adds rejected for a full table at 90% load with random keys | none | none in 117,964 (full) and 3,686 (reduced) | `make test-order` |
| sketch estimates below the exact windowed count | none | none | every top-level test, `make test-sketch` |
| pairs within (e/width) of the window total at pane boundaries | 99% | 100% | `make test-top-line_rate_full`, `make test-top-clean` |
| state differences of clean sessions under about 5% bad input | none | none | `make test-top-errors` |
| spoofing and layering cases of the design review (S1 to S5), every alert and pattern table read against the model | pass | pass, unchanged with momentum ignition | `make test-top-pattern_steady`, `_requote`, `_sets`, `_resync`, `_silence`, `make test-pattern` |
| momentum cases of the design review (M1 to M4), every alert and momentum table read against the model | pass | pass | `make test-top-momentum_narrow`, `_sets`, `_window`, `_scrub`, `make test-pattern` |
| power-up from random state after core resets of 2 to 12 cycles, also with the core clock started after the release, port resets under a merge pause and right after a frame's last beat, a core reset across a frame's end, a core reset swept in tenths of a MAC cycle across the first and the last beat of a frame on an enabled and a disabled port, port resets during and just after a core reset, levels lowered past 2^32 - 1, replaces made suspect by their second operation, an order key across symbol resynchronizations | pass, every counter and read as the model gives | pass | `make test-top-power_up_2` to `_12`, `_late_12`, `_late_40`, `_stopped_12`, `_full`, `make test-top-port_reset_paused`, `port_reset_frame_end`, `core_reset_frame_end`, `core_reset_frame_sweep`, `core_reset_frame_sweep_disabled`, `core_reset_frame_start`, `core_reset_port_reset`, `level_subtract`, `replace_suspect`, `resync_order_key` |
| message latency, MAC last byte to the core | 12 core cycles budget | 10.9 | `make test-ingest` |
| planted faults caught by their unit test | every row, at most two waived | 78 of 82 killed, 2 proved equivalent, 2 waived | `make mutants` |
| line and branch coverage of the RTL | 90% | 99.7% of lines, 99.2% of branches, every top-level test run | `make coverage` |
| cover points of the test plan | every point hit | 176 of 176 cover properties hit (54 of them the pattern tracker's and 54 the throttle controller's), and the alert position cross of the testbench with all 92 bins | `make coverage` |
| order-table forwarding and exclusive ownership | proved | bounded proofs, 18 steps from reset and 28 from a filled table, reaching a full stash and a relocation | `make formal` |
| pane expiry in a window bank, jumps of 0 to 40 panes | proved | bounded proof, 16 steps at 4 keys and 15 at 2 keys | `make formal` |
| throttle controller's pipelined table against one slot at a time, no level change lost | proved | bounded proofs at 4 entries: 22 cycles with a command FIFO of 4, 18 cycles with every time bit free; the scaled sums and compare trees by induction | `make formal` |
| pattern tracker's pipelined pair tables against one event at a time | proved, five back-to-back events into one set | bounded proofs at 2 sets: 20 steps for the results of the first two slots after the sweep in both tables, 15 steps for every word that the first four slots write into the spoofing table and, in a task of its own, the momentum table; five back-to-back events into one set reached by the cover task only | `make formal` |
| setup slack at 575 MHz, slow corner, register to register, each unit alone at full size | 0 ps | every unit meets on every path: between registers `vq_book` +44.3 ps, `vq_alert` +49.8 ps, `vq_pattern` +55.4 ps, `vq_sketch` +71.7 ps, the others +126.4 ps or more; inputs under the unit budget and outputs into their loads +27.1 ps or more | `make synth-units`, `make synth-<unit>` |
| setup slack of the whole `vq_top` at full size, from the unit netlists | 0 ps | +27.6 ps (inside the session sequencer); no path between units among the 20,000 worst endpoints, which reach +291.6 ps | `make synth-top` |
| whole reduced `vq_top`, the layout sign-off: routing, setup and hold at WC and BC, minimum and maximum delays on every port, routed netlist proved equal to the RTL | every net routed, no violation, no negative slack, proved | 0 unrouted, 0 violations, setup +115.0 / +657.5 ps, hold +31.5 / +9.4 ps at WC / BC, proved equal (861,120 cells) | `make pnr`, `make pnr-check`, `make pnr-equiv` |
| synthesized reduced `vq_top` netlist in the top-level test `smoke` | pass | pass | `make pnr-gates` |
| synthesized reduced `vq_top` from unknown values: control outputs known after reset | every cycle | all 40,000 cycles, the throttle stream's valid and last among the outputs | `make pnr-reset` |
| layout of the reduced build, unit by unit (not the sign-off) | every unit | `vq_throttle` on the present RTL (setup +493.3 / +882.5 ps, hold +49.8 / +18.1 ps at WC / BC, proved equal); the other 11 unit tops passed on earlier RTL | `make pnr PNR_TOP=<unit>` |

## Known issues

- The layouts of the unit tops alone other than `vq_throttle` were made on
  earlier RTL and under the earlier crossing limit of one period of the
  receiving clock. They are not the sign-off and were not rerun.
- The slacks of single paths move by tens of picoseconds with small changes
  of a unit's RTL, and a net of some hundreds of loads is much slower in the
  whole design, with the wire estimate of the whole die, than in its unit
  alone (`make synth-top`, `make synth-<unit>`).
- The reports of `make synth-<unit>` can leave out paths through a net that
  synthesis keeps. In one netlist of the alert engine, a path from the
  statistics FIFO's head selection into the DMA beat register missed by
  40.6 ps and was found only by timing the netlist again as written, as
  `make synth-top` does. That path meets by 576.3 ps in the present RTL.
- The synthesis tool's own estimate after layout misses by 21 to 58 ps in
  every unit top but the ingest port and the window bank, in most of them on
  an output to another unit, whose load already holds the wire estimate of
  the whole die (`make synth-<unit>`).
- A core reset asserted again within about one MAC cycle after a port has
  seen the release of the one before is taken by that port as part of the
  earlier reset. The count of a frame in progress at the earlier reset, which
  the port has not yet passed to the core, then appears after the later
  one instead of being cleared by it. The frame is still counted once. This
  was found by reading the RTL and by a simulation of the port alone, and
  has no top-level test.
- The checker bounds the rise of `tready` after a port reset's release by
  400 core cycles, because the specification gives no figure
  (`make test-top-port_reset_paused`).
- The participant directory's `init_done_o` is the window bank's own sweep
  flag, which the directory also reads, because the bank serves the sketch
  engine too and has a single flag output.
- The pattern tracker's proof does not reach five back-to-back events into
  one set. After three attempts (24 steps with six events, narrowed clock
  steps, and each control word checked against one reference step from the
  words written before it, with the pipeline's views as lemmas) the
  deepest that finishes checks every word that the first four slots after
  the sweep write, three of them events, for each table in a task of its
  own (15 steps), and the results of the first two slots (20 steps). Five
  back-to-back events into one set are reached only by the cover task and
  checked in simulation against the unit reference (`make formal`,
  `make test-pattern`). The four tasks take about 8 minutes each on a
  loaded machine.
- The momentum scrubber case (`make test-top-momentum_scrub`) holds a way
  open across scrubber passes and reopens the closed direction beside it,
  but cannot reach the tracker clock's wrap at 2^48 ns. At the ports a
  symbol resynchronization waits for the order table's longer scrubber pass,
  so the tracker's own bound of one pass in 64 idle slots (reduced) is
  checked inside the tracker, by the assertion of the unit test (`make
  test-pattern`) and by a watch that every top-level test binds into it
  (worst 63 idle slots in `make test-top-momentum_scrub`).
- The momentum totals word is 145 bits, three tile columns of 64, so 47
  bits of each of its rows are unused.
- CI on a clean clone with an empty HOME (`.ci/run`, which runs `make ci`)
  took 27.5 minutes on the 8-core machine with nothing else running, within
  the half-hour aim: 115 tests, 82 planted faults, 99.7% of lines, 99.2% of
  branches and 176 of 176 cover properties. It was not measured on a machine
  with fewer cores.
- The session protocol model with two sessions took 595 s under a load of
  35 to 45, over the five-minute limit; it took 216 s on a quiet machine
  (`make model`).
- The whole design at full size is timed from the units' own netlists,
  because a flat synthesis needs more than the machine's 24 GB, so no
  logic is optimized across unit boundaries.
- The session protocol model's run with two sessions holds a
  resynchronization with the start flag until no copy of the session is in
  a port, because with copies it ran past five minutes. The run with one
  session covers copies in flight (`make model`).
- The order-table pipeline model has one RAM read register where the RTL has
  two, because the version with two ran past five minutes, and it adds
  orders of quantity 1 only (`make model`).
- The order-table proof uses eight fixed keys and watches one of them. From
  reset it is bounded at 18 steps, which reach the stash but not a full
  stash or a relocation. Those are reached only from a fixed filled start,
  where the 13-step relocation bound lies beyond the proof's depth
  (`make formal`).
- The stash test runs on the reduced build only. At full size no two keys
  share all four buckets, so a closed group of 80 orders cannot be built.
- Where the specification leaves an add free to be refused, the checker
  takes its outcome from the next counter read, and an add that no read
  decides is taken as accepted. A window move that may start anywhere in a
  range is followed from the two ends of the range only.
- The top-level APB bus model always writes with every byte strobe set, so
  a write with a strobe low is tested in the control unit's own test only.
  Status and counter reads under traffic are accepted against any model
  state of the last 400 cycles, because the specification gives no latency
  for them.
- The checker bounds pane record drops leniently, because the
  specification gives no cycle at which a pane record is queued, and holds
  heavy-hitter records only to the tracker's round rule. In `make
  test-top-core_reset_slow_sink` no alert record is dropped or lost at the
  reset.
- The arrays on register-file macros are simulated only in `make test-ram`,
  which `make coverage` does not run, and in the netlist test.
- The heavy-hitter tracker has 40,874 registers at full size against an aim
  of about 40,000. At reduced size its pane RAMs are below the macro size and
  are built as 28,672 flip-flops.
- Arrays of more than 64 words are built from 64 x 64 tiles, because the
  128 x 64 tile cannot be routed, which makes their tile area 1.67 times as
  large.
- At BC the libraries leave out the A to Y arcs of several XOR2 and XNOR2
  cells, which the router reports and passes by, so BC paths through those
  cells may not be timed.
- The throttle checker applies the release bound, the latency bound and
  exact counters only while the gateway takes every beat. Under
  backpressure it checks resends, counters and releases within ranges, and
  a `THR_DEFERRED` read exactly only after the stream has drained. It counts
  free slots on the merge log's cycles, and treats the epoch slot of a cap
  change as busy for the release bound.
- The throttle unit testbench matches each participant's identical updates
  greedily against the possible splits of caps events, so a stream that
  only a different matching explains would fail falsely.
- The throttle controller's bounded proof checks about four decided slots
  at full width (18 cycles) and, with a command FIFO of 4, 22 cycles. It
  does not prove that a queued command is eventually sent, and it checks
  the stream's beats against its own reference queue (`make formal`).
