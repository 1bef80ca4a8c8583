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
- Sequencing of 64 sessions with gap, duplicate and replay detection,
  symbol quarantine, and session resynchronization at a given start number
  for sessions carried on both ports.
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

## Release

This is release 1.0. Every feature of the requirements is in the RTL, no
test fails, and every figure in the results table below was measured on this
state with the make target it names. The reduced build is laid out unit by
unit. What is still short is listed under the known issues.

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
than 24 GB. The reduced build is laid out unit by unit, as the
specification allows for a block past 40,000 cells: `make pnr
PNR_TOP=<unit>` takes one unit top of `rtl/vq_reduced.f` through
synthesis, layout at both corners and the sign-off checks with
`syn/config.mk` and the constraints in `syn/vq_top.sdc`, for each of
`vq_port`, `vq_front`, `vq_sequencer`, `vq_order_table`, `vq_book`,
`vq_pdir`, `vq_sketch`, `vq_heavy`, `vq_alert` and `vq_csr`. `make
pnr-gates` and `make pnr-reset` run the synthesized netlist of the whole
reduced `vq_top` in the top-level test `smoke` and through reset from
unknown values. `doc/synthesis.rst` describes both.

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
| planted faults caught by their unit test | every row, at most two waived | 43 of 46 killed, 1 proved equivalent, 2 waived | `make mutants` |
| line and branch coverage of the RTL | 90% | 99.4% of lines, 99.1% of branches | `make coverage` |
| cover points of the test plan | every point hit or excluded with a reason | 64 of 64 cover properties hit, 3 points of the plan excluded with their reasons | `make coverage` |
| order-table forwarding and exclusive ownership | proved | bounded proofs, 18 steps from reset and 28 from a filled table, reaching a full stash and a relocation | `make formal` |
| pane expiry in a window bank, jumps of 0 to 40 panes | proved | bounded proof, 16 steps at 4 keys and 15 at 2 keys | `make formal` |
| setup slack at 575 MHz, slow corner, register to register, each unit alone and the whole `vq_top` at full size | 0 ps | +3.4 ps worst (`vq_pdir`, and the same path in `vq_top`, where no path from an input under the port budget is worse) | `make synth` |
| heavy-hitter tracker registers at full size | about 40,000 | 40,870 | `make synth-vq_heavy` |
| layout of the reduced build, unit by unit: every net routed, no design rule violation, no negative setup or hold slack at WC and BC, minimum and maximum delays on every port, routed netlist proved equal to the RTL | every block | all 10 unit tops pass; worst setup slack +35.1 ps at WC (`vq_book`), worst hold slack +9.5 ps at BC (`vq_order_table`) | `make pnr PNR_TOP=<unit>` |
| synthesized reduced `vq_top` netlist in the top-level test `smoke` | pass | pass | `make pnr-gates` |
| synthesized reduced `vq_top` from unknown values: control outputs known after reset | every cycle | all 40,000 cycles | `make pnr-reset` |

## Known issues

- The reduced build is signed off unit by unit. The whole reduced `vq_top`
  routes with no design rule violation and meets setup at both corners, but
  misses hold at BC by 99.0 ps on the DMA data and MAC `tready` outputs,
  because its output ports are held to the virtual clock's WC latency in the
  BC check, and its routed netlist has not been proved equal to the RTL
  (`make pnr-check`). The top's own logic (reset synchronizers and sideband
  registers, about 1,100 cells) and the wiring between the units therefore
  have no sign-off.
- A unit laid out alone times its ports against virtual clocks that take the
  clock tree's arrival at its registers, with one latency for both corners.
  Ports are therefore padded for the spread between WC and BC as well, and
  the book holds 34,186 hold buffers (`make pnr PNR_TOP=vq_book`).
- The whole design at full size is timed from the units' own netlists,
  because a flat synthesis needs more than the machine's 24 GB, so no
  logic is optimized across unit boundaries.
- `vq_pdir` meets 575 MHz by 3.4 ps before layout, and the synthesis
  tool's own estimate after layout misses by 12 ps (`make synth-vq_pdir`).
  It met the clock in its reduced layout by 121.2 ps.
- The session protocol model's run with two sessions holds a
  resynchronization with the start flag until no copy of the session is in
  a port, because with copies it ran past five minutes. The run with one
  session covers copies in flight (`make model`).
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
- The top-level APB bus model always writes with every byte strobe set, so
  a write with a strobe low is tested in the control unit's own test only.
  Status and counter reads under traffic are accepted against any model
  state of the last 400 cycles, because the specification gives no latency
  for them.
- The arrays on register-file macros are simulated only in `make test-ram`,
  which `make coverage` does not run, and in the netlist test.
- The heavy-hitter tracker has 40,870 registers at full size against an aim
  of about 40,000. At reduced size its pane RAMs are below the macro size and
  are built as 28,672 flip-flops.
- Arrays of more than 64 words are built from 64 x 64 tiles, because the
  128 x 64 tile cannot be routed, which makes their tile area 1.67 times as
  large.
