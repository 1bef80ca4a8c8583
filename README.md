# Voltaic-QSD

Voltaic-QSD is an in-line quote-stuffing and order-abuse surveillance engine
for an exchange's drop-copy network. It takes two 25GbE feeds of 32-byte
order events in Ethernet/IPv4/UDP frames, keeps the live orders and a
full-depth book per symbol, counts every participant and participant-symbol
pair over sliding windows, and writes alert records to a host DMA stream.

```
            MAC clock            |                         core clock, 575 MHz
 mac0 AXIS -> ingest -> FIFO ====|=> decode --\
                                 |            merge -> validate -> sequencer -> order table -> book
 mac1 AXIS -> ingest -> FIFO ====|=> decode --/                                                  |
                                 |   participant directory <-----------------------------------------+
                                 |        |
                                 |   sketch -> alert engine -> alert/statistics FIFOs -> DMA AXIS
                                 |        \-> heavy hitters ------------^
                                 |   APB -> control and status (registers, configuration, counters, interrupts)
```

## Features

- Two AXI4-Stream MAC ports at 390.625 MHz with Ethernet, optional VLAN,
  IPv4 with options and UDP checks, cut-through message delivery and a
  per-message CRC-16.
- One ordered pipeline of slots in the core clock, one event a cycle.
- Sequencing of 64 sessions with gap, duplicate and replay detection and
  symbol quarantine.
- Order table of 128K entries (4-way cuckoo hash, buckets of 4, 64-entry
  stash, background relocation).
- Book per symbol and side: a 256-tick window and 32 overflow levels, best
  prices after every event.
- Windowed counters for 4,096 participants and a 4 x 4,096 count-min sketch
  with conservative update, 16 panes per window.
- 256 heavy-hitter slots, five alert classes with hysteresis and a rate limit
  per participant.
- APB4 registers, shadowed configuration switched at a pane boundary,
  counters for every drop and reject cause, and interrupts.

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
make lint test elab formal mutants coverage
```

`make lint` runs Verilator and slang on both builds, `make test` runs every
unit and top-level test in the simulator, `make elab` checks the whole
design for latches, loops and undriven or multiply driven nets, `make formal`
runs the SymbiYosys proofs, and `make mutants` runs the planted faults of
`dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy)
against their tests. `make coverage` reruns the unit tests and fifteen
top-level tests under Verilator, reports line and branch coverage of the
RTL, and counts the hits of every cover point of the test plan. The tools
that run each step are listed in `tools/README.rst`.

Protocol models (`make model`, Rumur), synthesis and layout run outside
CI. `make synth` synthesizes each unit at full size and then builds
the whole design from the units' netlists, because a flat run needs more
than 24 GB. `make pnr` lays out the reduced build from `rtl/vq_reduced.f`
with `syn/config.mk` and the constraints in `syn/vq_top.sdc`, whole by
default or one unit with `PNR_TOP=<unit>`, as `doc/synthesis.rst`
describes. The whole reduced `vq_top` does not finish layout today, so the
units are laid out one by one (see the known issues).

## Results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| alert latency, last byte at the MAC to first DMA beat, packed frames at line rate on both ports | 120 core cycles | 62 worst (full and reduced) | `make test-top-line_rate`, `make test-top-line_rate_full` |
| alert latency with DMA backpressure and statistics records | 120 core cycles | 75 worst | `make test-top-backpressure` |
| events lost or reordered at line rate on both ports, table at 90% load, reduced build (3,686 orders) | none | none in 12,886 messages, 19.9% of adds relocating | `make test-top-throughput` |
| the same on the full build (117,964 orders) | none | none in 127,164 messages, 11.3% of adds relocating (518 of 4,600) | `make test-top-throughput_full` |
| adds rejected for a full table at 90% load with random keys | none | none in 117,964 (full) and 3,686 (reduced) | `make test-order` |
| sketch estimates below the exact windowed count | none | none | every top-level test, `make test-sketch` |
| pairs within (e/width) of the window total at pane boundaries | 99% | 100% | `make test-top-line_rate_full`, `make test-top-clean` |
| state differences of clean sessions under about 5% bad input | none | none | `make test-top-errors` |
| message latency, MAC last byte to the core | 12 core cycles budget | 9.9 | `make test-ingest` |
| planted faults caught by their unit test | every row, at most two waived | 38 of 41 killed, 1 proved equivalent, 2 waived | `make mutants` |
| line and branch coverage of the RTL | 90% | 99.4% of lines, 99.1% of branches | `make coverage` |
| cover points of the test plan | every point hit or excluded with a reason | 64 of 64 cover properties hit, 3 points of the plan excluded with their reasons | `make coverage` |
| order-table forwarding and exclusive ownership | proved | bounded proofs, 18 steps from reset and 28 from a filled table, reaching a full stash and a relocation | `make formal` |
| pane expiry in a window bank, jumps of 0 to 40 panes | proved | bounded proof, 16 steps at 4 keys and 15 at 2 keys | `make formal` |
| setup slack at 575 MHz, slow corner, register to register, each unit alone and the whole `vq_top` at full size | 0 ps | +3.4 ps worst (`vq_pdir`, and the same path in `vq_top`) | `make synth` |
| heavy-hitter tracker registers at full size | about 40,000 | 40,870 | `make synth-vq_heavy` |
| layout of the reduced build, each unit alone: every net routed, no design rule violation, no negative setup or hold slack at WC and BC, routed netlist proved equal to the RTL | every block | 8 units pass (port, front end, sequencer, order table, participant directory, alert engine, control unit, and the sketch from a netlist made before the synthesis margin); the book misses setup at WC by 28.0 ps; the heavy-hitter tracker and the whole `vq_top` are not laid out | `make pnr PNR_TOP=<unit>` |
| synthesized reduced `vq_top` netlist in the top-level test `smoke` | pass | pass | `make pnr-gates` |
| synthesized reduced `vq_top` from unknown values: control outputs known after reset | every cycle | all 40,000 cycles | `make pnr-reset` |

## Known issues

- `make pnr` does not pass. Laid out alone, the book misses setup at WC by
  28.0 ps on an input path, because hold repair against port delays taken
  from the ideal clock adds about 850 ps of buffers to it (the book holds
  47,748 hold buffers behind a clock tree of about 409 ps). The
  heavy-hitter tracker has not been laid out. The whole reduced `vq_top`,
  with an earlier state of the RTL, reached global routing after 71 minutes
  with 14,509 tracks of overflow and was stopped, so the whole design has
  no routed sign-off and no proof of a routed netlist.
- The whole `vq_top` at full size meets the clock between registers, but
  paths from the APB inputs miss the 30% input budget by up to 175 ps when
  timed with the wire estimate of the whole die, through the control unit's
  write strobe of 652 loads. The same paths have 286 ps of slack in
  `vq_csr` alone (`make synth`).
- The whole design at full size is timed from the units' own netlists,
  because a flat synthesis needs more than the machine's 24 GB, so no
  logic is optimized across unit boundaries.
- `vq_pdir` meets 575 MHz by 3.4 ps before layout, and the synthesis
  tool's own estimate after layout misses by 12 ps (`make synth-vq_pdir`).
- A live copy of a message that is still in flight through the other port
  when its session is resynchronized synchronizes the session on its own
  number and is applied again. The next live message quarantines the
  session's symbols, but nothing does if the feed has ended.
- The order-table pipeline model has one RAM read register where the RTL has
  two, because the version with two ran past five minutes. Its relocation
  run took 379 s on a loaded machine, over the five-minute limit
  (`make model`).
- The order-table proof uses eight fixed keys and watches one of them. From
  reset it is bounded at 18 steps, which reach the stash but not a full
  stash or a relocation. Those are reached only from a fixed filled start
  (`make formal`).
- Three cover points of the test plan are not measured, because nothing in
  the design marks them: padding after a short payload, a frame with no
  message, and an alert at each of the 46 positions of a frame. Some cover
  points reach unit internals by name.
- The stash test runs on the reduced build only. At full size no two keys
  share all four buckets, so a closed group of 80 orders cannot be built.
- Where the specification leaves an add free to be refused, the checker
  takes its outcome from the next counter read, and an add that no read
  decides is taken as accepted. A window move that may start anywhere in a
  range is followed from the two ends of the range only.
- The specification bounds no relocation latency. The unit test holds its own
  bound of 100 cycles, and one planted fault (row 30) is caught only by its
  monitor of the relocation issue rule.
- The heavy-hitter tracker has 40,870 registers at full size against an aim
  of about 40,000. At reduced size its pane RAMs are below the macro size and
  are built as 28,672 flip-flops.
- Arrays of more than 64 words are built from 64 x 64 tiles, because the
  128 x 64 tile cannot be routed, which makes their tile area 1.67 times as
  large.
