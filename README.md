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
| `dv/` | unit testbenches, the top-level testbench, the reference model, formal proofs and protocol models |
| `doc/` | the interface specification, microarchitecture chapters, design review, test plan and synthesis notes |
| `syn/` | constraints and layout configuration |
| `sw/` | the C register header |
| `tools/` | the tool commands and versions |

## Use

```
make lint test elab formal mutants coverage
```

`make lint` runs Verilator and slang on both builds, `make test` runs every
unit and top-level test in the simulator, `make elab` checks the whole
design for latches, loops and undriven or multiply driven nets, `make formal`
runs the SymbiYosys proofs, and `make mutants` runs the 30 planted faults of
`dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy)
against their tests. `make coverage` reruns the unit tests and two top-level
tests under Verilator and reports line and branch coverage of the RTL. The tools
that run each step are listed in `tools/README.rst`.

Protocol models (`make model`, Rumur), synthesis and layout run outside CI.
`make synth` synthesizes each unit and then the whole design at full size,
and `make pnr` lays out the reduced build from `rtl/vq_reduced.f` with
`syn/config.mk` and the constraints in `syn/vq_top.sdc`, as
`doc/synthesis.rst` describes. Both fall short today, as the known issues
say.

## Results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| alert latency, last byte at the MAC to first DMA beat, packed frames at line rate on both ports | 120 core cycles | 62 worst (full and reduced) | `make test-top-line_rate`, `make test-top-line_rate_full` |
| alert latency with DMA backpressure and statistics records | 120 core cycles | 71 worst | `make test-top-backpressure` |
| events lost or reordered at line rate on both ports, table at 90% load (reduced build, 3,686 orders), 13% of adds relocating | none | none in 12,886 messages | `make test-top-throughput` |
| adds rejected for a full table at 90% load with random keys | none | none in 117,964 (full) and 3,686 (reduced) | `make test-otable` |
| sketch estimates below the exact windowed count | none | none | every top-level test, `make test-sketch` |
| pairs within (e/width) of the window total at pane boundaries | 99% | 100% | `make test-top-backpressure` |
| state differences of clean sessions under about 5% bad input | none | none | `make test-top-errors` |
| message latency, MAC last byte to the core | 12 core cycles budget | 9.9 | `make test-ingest` |
| planted faults caught by their unit test | 30, at most two waived | 27 killed, 2 proved equivalent, 1 waived | `make mutants` |
| line and branch coverage of the RTL | 90% | 99.4% of lines, 99.0% of branches | `make coverage` |
| pane expiry in a window bank, jumps of 0 to 40 panes | proved | bounded proof, 16 steps at 4 keys and 15 at 2 keys | `make formal` |
| setup slack at 575 MHz, slow corner, per unit | 0 ps | see `doc/synthesis.rst`; several units miss by up to 140 ps before layout | `make synth` |

## Known issues

- `test-top-replace_window` and `test-top-stash` fail: the reference model
  does not predict `OVERFLOW_FULL` (the book's window placement) or
  `TABLE_FULL` (where the order table places entries), so the design's
  counts, suspect flags and reads differ from it. They are listed in
  `KNOWN_FAIL` and do not fail `make test`.
- Timing at 575 MHz is not met before layout. At the slow corner with wire
  loads, `vq_alert` misses by 115 ps and the book, window bank, participant
  directory, sketch and heavy-hitter units by 91 to 140 ps on 29- to 32-bit
  adders (`make synth`); the order table has not been synthesized alone, and
  the full-size `vq_top` has not completed synthesis.
- `make pnr` does not pass: the ingest port alone routes clean at both
  corners and is proved equal to its RTL, but blocks with many register-file
  tiles (the sketch) leave router design-rule violations at the tiles' pin
  edges, and the reduced `vq_top` has not been laid out. The gate-level test
  and the start-from-X reset check have not run.
- The test plan's cover points are listed in the test plan but not measured;
  `make coverage` counts lines and branches only.
- The heavy-hitter tracker uses about 195K flip-flops against the plan's
  100K, and the sketch takes 9 cycles against its budget of 8 (the
  participant directory and sketch together meet their 16).
- A retransmitted message that reaches a session right after its
  resynchronization synchronizes it on an old number, and a loss just before
  the resynchronization of an in-sequence session opens no gap. The
  specification gives the software rule that avoids the second; the first
  has no fix in this release.
- The order table has no formal proof of its forwarding and no Murphi model
  of its pipeline. The protocol models cover the session rules, the
  sequencer pipeline and pane advance only.
