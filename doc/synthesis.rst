Synthesis and layout
====================

Voltaic-QSD is synthesized at full size for the ASAP7 PDK and timed at the
slow corner against the clocks of the interface specification. Layout runs on
the reduced build, whose sizes are listed in the interface specification, to
routed GDS at both corners. The commands behind each step are described in
the Tools document in ``tools/``.

Libraries and corners
---------------------

All logic uses the RVT cells of the asap7 platform of OpenROAD-flow-scripts.
Synthesis sees the slow corner alone. Layout optimizes at the slow corner and
signs off at both.

======  ========  =======  ===========  ==========================
Corner  Cells     Supply   Temperature  Used by
======  ========  =======  ===========  ==========================
WC      SS, RVT   0.63 V   100 C        make synth, make pnr
BC      FF, RVT   0.77 V   25 C         make pnr
======  ========  =======  ===========  ==========================

RAM macros
----------

An array of more than 4,096 bits behind ``vq_ram_1r1w`` or ``vq_ram_dc`` is
built from the platform's register-file macros when ``VQ_RAM_MACROS`` is
defined, which synthesis and layout do. Smaller arrays, and every array in
simulation and lint without the define, stay as registers. The macros have
one read port and one write port with separate clocks and a write mask. In
``vq_ram_1r1w`` both clocks are the core clock; in ``vq_ram_dc`` the write
clock is the MAC clock and the read clock the core clock.

===================  ==========================  ===============================
Array depth          Tile                        Words in a tile row
===================  ==========================  ===============================
up to 32             ``fakeregfile_32x46``       one
33 to 64             ``fakeregfile_64x64``       one
above 64             ``fakeregfile_64x64``       one, or 2^n words of 32 bits or
                                                 fewer under the write mask
===================  ==========================  ===============================

The platform's ``fakeregfile_128x64`` is not used. Its M4 supply rails end
24 nm from its signal pins, well inside the 72 nm that M4 requires next to
wide metal, so a route into most of its pins is a design rule violation
whatever the placement. Arrays of more than 64 words are built from 64 x 64
tiles instead, at 229.3 um2 for 4,096 bits against 275.2 um2 for 8,192, which
makes their tile area 1.67 times as large.

Both wrappers build their tiles through ``vq_ram_tiles``, which places the
tiles side by side for width and in banks for depth. It takes a tile depth
(32 or 64), a bank count and a row width, and has a write port with a bit
mask in the write clock and a read port in the read clock. ``vq_ram_1r1w``
drives both clocks from the core clock and supplies the mask of the
addressed word in a packed row. ``vq_ram_dc`` writes whole rows with an
all-ones mask. Bits of the last tile column beyond the row width are tied
to zero and never read.

The write port decodes the bank and drives the mask of the addressed word,
so a packed row is never read back before a write. The read port enables
only the addressed bank and registers its bank (in ``vq_ram_tiles``) and
word (in ``vq_ram_1r1w``), and every tile holds its output while it is not
read, so the word of the last read stays selected. The read latency of each
wrapper is unchanged: with ``READ_LATENCY`` 2 the macro output and the bank
multiplexer form the second cycle, and ``vq_ram_dc`` keeps its registered
read. A read and a write of the same address in one cycle return the old
contents, as in the behavioural model.

The macros' Liberty files give a read clock-to-output delay of 218 ps and
setup and hold times of 50 ps on every input, at both corners. Synthesis keeps
each tile as an instance with that timing. The simulation models in
``rtl/lib/macros`` (listed in ``macros.f``) are used with the netlist and
with the define.

The unit test of the wrappers (``make test-ram``) runs its testbench twice,
once with ``VQ_RAM_MACROS`` and the macro models and once with registers.
It drives random reads and writes, including a read of the word written in
the same cycle and in the cycle before, into these arrays and compares the
output on every cycle with an array of its own:

===============  =====================  =============  =======================
Wrapper          Words x bits           Read latency   Built from, with macros
===============  =====================  =============  =======================
``vq_ram_1r1w``  32 x 200               1              one bank of 32 x 46
``vq_ram_1r1w``  64 x 128               2              one bank of 64 x 64
``vq_ram_1r1w``  200 x 90, 512 x 70,    2, 1, 1        4, 8 and 2 banks of
                 100 x 50                              64 x 64
``vq_ram_1r1w``  1,024 x 16, 1,024 x    1, 2, 1, 2     64 x 64, with 4, 2, 2
                 32, 1,024 x 20,                       and 4 words a row
                 301 x 16
``vq_ram_1r1w``  64 x 16, 128 x 32      1, 2           registers
``vq_ram_dc``    32 x 290, 100 x 100    1              32 x 46 and 64 x 64,
                                                       two unrelated clocks
===============  =====================  =============  =======================

With seed 1 each build compared 1,300,004 cycles of read output and found no
difference (``make test-ram``). The test does not cover reads and writes of
one address in the same instant in ``vq_ram_dc``, which the message FIFO
never makes.

Constraints
-----------

The constraints are ``syn/vq_top.sdc``. They apply to ``vq_top`` and to every
unit top synthesized alone: a port whose name begins with ``mac0_``,
``mac1_`` or, on a lone ingest port, ``mac_`` belongs to that MAC clock, and
every other port to the core clock.

======  ===============  ===========  =============
Clock   Port             Period       Frequency
======  ===============  ===========  =============
core    ``clk_i``        1,739 ps     575 MHz
mac0    ``mac0_clk_i``   2,560 ps     390.625 MHz
mac1    ``mac1_clk_i``   2,560 ps     390.625 MHz
======  ===============  ===========  =============

Every input and output has a maximum and a minimum delay against its clock.
Inputs are driven by a ``BUFx2`` cell and outputs drive 2 fF.

=========  ==========================  ==========================
Ports      Maximum delay               Minimum delay
=========  ==========================  ==========================
inputs     30% of the period           5% of the period
outputs    30% of the period           -5% of the period
=========  ==========================  ==========================

A unit top synthesized alone at full size also reads ``syn/unit.sdc``,
because the whole design is timed from the unit netlists as written, with
nothing between one unit's output register and the inputs of the next. Its
outputs to other units carry the load of the units that read them, and they
must arrive by the 30% of the period at which the next unit's input budget
starts. The MAC, DMA, APB and interrupt ports of the block, the front end's
merge outputs, which only the testbench reads, and the whole window bank keep
the block's constraints. The front end's ``cmd_ready_o`` takes the unit load
but keeps the block's output budget, because it is a gate after registers.

=====================  ======  ====================  =====================================
Outputs                Load    Maximum delay         Figure behind the load
=====================  ======  ====================  =====================================
``slot_o``             120 fF  70% of the period     one bit of the book's slot reaches
                                                     136 inputs of the participant
                                                     directory and the pattern tracker,
                                                     113 fF with the wire estimate of the
                                                     whole die (``make synth-top``)
every other output to  10 fF   70% of the period     the unit netlists load an input with
another unit                                         at most 5 pins, apart from the
                                                     directory's slot (67)
=====================  ======  ====================  =====================================

The pin counts are those of the netlists of ``vq_port``, ``vq_front``,
``vq_sequencer``, ``vq_order_table``, ``vq_book``, ``vq_pdir`` and
``vq_heavy`` from ``make synth-<unit>``. The inputs of the sketch engine, the
pattern tracker, the alert engine, the control unit and the top's own logic
were not counted.

Synthesis otherwise takes an output's load to lie behind a buffer that layout
puts at the port, so these units are synthesized without such buffers, and
the load falls on the cell that drives the port (see the Tools document).

The timing exceptions and their reasons:

==================================  ==========================================================
Exception                           Reason
==================================  ==========================================================
``set_max_delay`` of the shorter    Every crossing goes through the synchronizer wrapper or
of the two periods (the core's),    the message FIFO. A Gray pointer is sampled correctly only
clock latency left out, between     while the skew between its bits stays below the period of
every pair of clocks                the launching clock, and the core advances the FIFO's read
                                    pointer every cycle. The limit also keeps the quasi-static
                                    port settings (destination addresses and port) ordinary
                                    short paths into the MAC domain.
``set_false_path -hold`` between    Hold has no meaning between asynchronous clocks, and the
every pair of clocks                first stage of a synchronizer may go metastable by design.
``set_false_path`` to asynchronous  Reset nets are buffered only at placement, so recovery and
set and reset pins, before          removal are left out in synthesis and in the floorplan's
placement only (``unplaced.sdc``)   repair, and timed from placement on (``placed.sdc`` takes
                                    the exception back).
==================================  ==========================================================

Full-size synthesis
-------------------

``make synth`` synthesizes every unit top alone, with the full-size package
and its own file list, and then the whole ``vq_top``. A flat run of
``vq_top`` at full size needs more memory than the machine's 24 GB, so the
whole design is built from the units' own netlists. The top's own logic
(reset synchronizers, sideband registers and wiring) is synthesized with
every unit top as a black box, and the top is then timed as written, with
the unit netlists linked in. Paths across unit boundaries are timed in that
run with the units' real cells, so only the optimization across the
boundaries is lost. Each top gets a netlist, reports and a summary in
``build/synth/<top>``, and the table of all tops goes to
``build/synth/summary.txt``.

Synthesis optimizes register-to-register paths as if they were 12% longer
than they are. Without a margin it sizes a block to its own estimate of
the layout and trades the rest of the period for area, undoing fast adders,
and unit netlists landed up to 190 ps either side of the clock from one run
to the next. With 8% the book still landed between -84.9 and +34.0 ps from
one small change of its RTL or constraints to the next. The reported slack is
against the clock itself.

Slacks are those of the netlist at the slow corner with ideal clocks and wire
loads by fan-out, before any repair by layout. Synthesis builds buffer trees
on wide fan-out itself, so those are counted. A unit's ports carry the port
budgets above, so a slack that starts at an input of a unit is 30% of the
period tighter than it will be behind a register of its neighbour. The
column between registers leaves out paths from inputs and into outputs, and
the outputs column is the worst path from a register into an output. The
estimate column is the synthesis tool's own estimate of the worst slack
after layout. The figures below are of the present RTL and flow, each unit
synthesized alone by ``make synth-<unit>`` (``make synth-units`` runs them
all).

====================  =========  =========  ===========  ======  ========  ==========  =======  ======  ============
Top                   Cells      Registers  Area (um2)   Macros  Core,     Core,       Outputs  MAC     Estimate
                                                                 all (ps)  between     (ps)     (ps)    after
                                                                           registers                    layout (ps)
                                                                           (ps)
====================  =========  =========  ===========  ======  ========  ==========  =======  ======  ============
``vq_port``           11,709     3,061      2,358        7       353.8     926.1       353.8    367.4   29
``vq_front``          20,122     5,596      10,505       32      29.2      142.9       29.2     \-      -28
``vq_sequencer``      44,940     12,518     11,522       16      29.1      126.4       29.1     \-      -36
``vq_order_table``    371,571    37,855     1,343,902    5,632   148.6     156.1       148.6    \-      -58
``vq_book``           383,584    32,545     1,272,035    5,328   27.1      44.3        27.1     \-      -35
``vq_window_bank``    24,953     2,873      106,336      448     151.3     151.3       361.2    \-      29
``vq_pdir``           187,298    22,550     568,842      2,368   41.3      189.0       41.3     \-      -40
``vq_sketch``         124,531    20,915     429,356      1,792   41.3      71.7        41.3     \-      -30
``vq_heavy``          228,687    40,874     47,821       66      179.8     179.8       381.6    \-      -52
``vq_pattern``        225,665    36,574     564,556      2,316   55.4      55.4        379.4    \-      -38
``vq_alert``          144,556    34,057     404,286      1,664   27.1      49.8        27.1     \-      -34
``vq_csr``            28,529     8,086      4,967        0       177.3     177.3       358.1    \-      -36
``vq_throttle``       20,856     4,791      47,278       192     199.8     199.8       377.4    \-      -21
``vq_top``            1,805,077  262,489    4,709,962    19,420  27.6      27.6        \-       187.5   \-
====================  =========  =========  ===========  ======  ========  ==========  =======  ======  ============

Every unit and the whole design meet the clock on every path. The worst
path of most units is an output into the load that the whole design puts on
it. The tool's own estimate after layout misses in every unit but the port
and the window bank, in most of them on an output to another unit, whose
stated load already holds the wire estimate of the whole die. The
``vq_top`` row is ``make synth-top``, timed from the unit netlists above,
with 1,805,077 cells. Its worst path lies inside the session sequencer, from
its second stage into a record register.

Area includes the macros, at 229.3 um2 for each 64 x 64 tile.
``vq_window_bank`` is timed at its default parameters, one lane of 4,096
words, and is also part of ``vq_pdir`` and ``vq_sketch``. The MAC column of
``vq_top`` is the worse of the two MAC clocks, which are alike. The whole
design has no estimate after layout, because it is timed as written rather
than synthesized.

Every output of a unit that goes to another unit comes from a register that
drives that output and nothing else, apart from the exceptions that the
units' chapters list (the front end's ``cmd_ready_o`` and the participant
directory's ``init_done_o``). A register's own hold path counts as part of
it. ``make synth-top`` writes the worst path between each pair of units
among its 20,000 worst register endpoints to
``build/synth/vq_top/boundary_core.txt``. No path between units is among
them, so every such path has more than 291.6 ps to spare, the slack of the
last of those endpoints.

Before the outputs were sized for the whole design's loads, a bit of the
book's slot that 136 inputs of the participant directory and the pattern
tracker read left the book through an ``INVx1`` and missed by 7.1 ps. The
book now drives its slot from ``INVx2`` and ``INVx3`` cells.

A unit alone is timed with the wire estimate of its own die, and the whole
design with that of the whole die, so a net with some hundreds of loads is
much slower in ``make synth-top`` than in the unit's own run. Such nets are
cut up in the RTL by registered decodes and register copies, as the book's
and the alert engine's chapters describe. The slacks of single paths still
move by tens of picoseconds with small changes of a unit's RTL.

Layout
------

The reduced ``vq_top`` is 861,120 cells and 869 tiles after synthesis
(``make pnr-synth``). The layout of the whole reduced ``vq_top`` is the
sign-off, because only it times the paths between the units. A unit laid out
alone gives each of its ports the block's 30% budget, so two neighbours could
each spend 70% of a period on one path between them and both pass. The unit
layouts serve as a quicker check of one unit while it changes.
``make pnr PNR_TOP=<unit>`` synthesizes one unit top with its own file list
and the reduced package, then runs the flow of OpenROAD-flow-scripts with
``syn/config.mk`` and the constraints of ``syn/vq_top.sdc`` from the netlist
to GDS. ``make pnr`` without ``PNR_TOP`` takes the whole ``vq_top`` through
the same flow (see below). The netlist tests of the whole reduced ``vq_top`` run on its
synthesized netlist.

The flow's settings that are not the platform's defaults:

========================  =====================  ====================================================
Setting                   Value                  Reason
========================  =====================  ====================================================
``CORNER``                WC                     the libraries of every stage, so WC for optimization
``VQ_CORNERS``            WC BC                  one mode a corner from the clock tree on, in repair
                                                 and sign-off (``CORNERS`` is left unset)
``CORE_UTILIZATION``      35%, ``vq_top`` 25%    room for the macros' halos and the repair buffers,
                                                 and for the wiring between the units
``PLACE_DENSITY``         0.55, ``vq_top`` 0.45
``MACRO_PLACE_HALO``      2 um by 2 um           the tiles are 8 um wide, so the default wastes area
``HOLD_SLACK_MARGIN``     20 ps                  the macros' 50 ps hold is met only narrowly at BC
``PRE_`` and              ``unplaced.sdc``,      recovery and removal are left out before placement,
``POST_FLOORPLAN_TCL``    ``placed.sdc``         ports move to virtual clocks after it
========================  =====================  ====================================================

Port clocks
~~~~~~~~~~~

After the floorplan, ``syn/placed.sdc`` moves every port delay to a virtual
clock of the same period (``core_ports``, and ``mac_ports`` or
``mac0_ports`` and ``mac1_ports`` where the block has MAC ports), with the
same budgets, and constrains the crossings between the virtual clocks and the
other domain as between the real ones. Inside ``vq_top`` a unit's inputs come
from registers of its neighbours behind the same kind of tree, and its
outputs go to such registers, so each virtual clock takes the arrival of its
real clock at the block's registers as source latency. Timed from the ideal
edge instead, every input looked early by the whole tree delay, and hold
repair padded every input path by that much. The book then carried 47,748
hold buffers and missed setup at WC by 28.0 ps on an input path into
``u_header.u_header_ram``.

The tree is faster at BC than at WC, so the latency is set for each corner.
From the clock tree on, every stage of the flow and the sign-off check time
each corner in a mode of its own, with that corner's libraries and a copy of
the stage's constraints. In each mode the virtual clock's early latency is the
earliest arrival of the real clock at the block's registers at that corner,
and its late latency the latest, as the clock latency report gives them
(the Tools document describes the hook). The port budgets are unchanged.

With one mode for both corners, a virtual clock had a single latency, early
from the tree at BC and late from the tree at WC. Outputs then had to hold
past the WC tree in the BC check, and inputs could change from the BC tree in
the WC check, so ports were padded for the spread between the corners as
well. The small units carried more hold buffers than with the ideal edge (the
ingest port 1,984 against 356, the front end 10,133 against 3,041), the book
carried 34,186, and the whole ``vq_top`` missed hold at BC by 99.0 ps on its
output ports.

Checks
~~~~~~

After the flow, ``make pnr`` makes these checks, each of which fails the
target:

- the routed design, with the final SDC and extracted parasitics, has no
  negative setup or hold slack at WC or at BC;
- every port other than a clock has both a minimum and a maximum delay in the
  final SDC;
- every signal and clock net of two pins or more is routed, with no wiring
  fault and no design rule violation in the router's own check;
- the routed netlist is proved equal to the RTL, with the macros compared at
  their pins;
- for ``vq_top``, the synthesized netlist passes the top-level test ``smoke``
  (``PNR_GATE_TEST``), run by the testbench's own recipe on the netlist with
  the cell models of the platform and the macro models;
- for ``vq_top``, the synthesized netlist, started with every register
  unknown, leaves reset with every control output known on each of the
  40,000 core cycles after the release (``syn/vq_reset_check.sv``). The
  bench connects every port, holds the ready of the DMA and throttle streams
  high, and checks the valid and last of both streams, the DMA's ``tkeep``,
  ``pready``, ``pslverr``, the MAC ports' ready and the interrupt. ``make lint``
  elaborates it over the reduced RTL, so a port that it leaves open fails
  lint.

``make pnr`` synthesizes afresh and runs every check even when one fails.
``make pnr-check`` and ``make pnr-equiv`` reuse the netlist and the finished
stages of the flow while the netlist and constraints are unchanged.

For the netlist test, ``vq_front`` is kept as a module with its ports. A
netlist keeps no wire named ``merge_valid`` or ``merge_slot``, which the
testbench watches, so the copy of the netlist under test gets both, driven
from ``u_front.merge_valid_o`` and ``u_front.merge_slot_o``.

Results
~~~~~~~

The whole reduced ``vq_top`` is laid out by ``make pnr`` at 25% utilization
and a placement density of 0.45, which ``syn/config.mk`` sets for ``vq_top``
alone, on a die of about 1,161 x 1,161 um. Synthesis took 2 minutes and the
flow 15 minutes on the 8-core machine, with a peak of 19.4 GB in detailed
routing, and all of ``make pnr`` 28 minutes. Detailed routing ended with no
design rule violation in its own report. ``make pnr-check`` passed: no
unrouted net, no wiring fault, no design rule violation, every port with a
minimum and a maximum delay, and these slacks with the final SDC and
extracted parasitics:

=======  ===========  ==========  ====================  ====================
Corner   Setup (ps)   Hold (ps)   Port clock latency,   Port clock latency,
                                  core (ps)             MAC (ps)
=======  ===========  ==========  ====================  ====================
WC       115.0        31.5        879 to 1,021          274 to 307
BC       657.5        9.4         525 to 626            168 to 198
=======  ===========  ==========  ====================  ====================

The worst setup path at WC lies in the session sequencer's pane unit, from
one bit of a pane's end time into another. The worst hold path at BC is the
throttle stream's data register into its output port. The crossings between
the core and the MAC clocks, held to the core's period, meet with 982.8 ps
to spare. The routed netlist holds 22,088 hold buffers. ``make
pnr-equiv`` proved it equal to the RTL in about 4 minutes, with the tiles
compared at their pins.

The synthesized netlist of this layout (861,120 cells, 225,704 of them
registers, and 869 tiles) passed both netlist tests:

============================================  ==========================  ==========================
Figure                                        Value                       Measured by
============================================  ==========================  ==========================
top-level test ``smoke`` on the netlist       passed                      make pnr-gates
control outputs known after reset from X      on all 40,000 cycles        make pnr-reset
============================================  ==========================  ==========================

Unit layouts
~~~~~~~~~~~~

Every unit top of the design passed ``make pnr PNR_TOP=<top>`` with a port
clock latency for each corner, under the earlier limit of one period of the
receiving clock on each crossing. Only the throttle controller's row is of
the present RTL. The other rows are of earlier RTL, and those layouts have
not been made again, since the whole layout above is the sign-off. Slacks, unrouted
nets and violations are from its ``make pnr-check``, and the proof from its
``make pnr-equiv``. Cells and tiles are those of synthesis, before the
buffers of layout. Every port of these units has a minimum and a maximum
delay in the final SDC. The window bank is laid out within the participant
directory and the sketch engine, which hold its instances.

=====================  =======  =====  =========  =======  =======  =======  =======  ========  ==========  =======
Top                    Cells    Tiles  Die (um)   Setup    Hold     Setup    Hold     Unrouted  Violations  Routed
                                                  WC (ps)  WC (ps)  BC (ps)  BC (ps)  nets                  netlist
=====================  =======  =====  =========  =======  =======  =======  =======  ========  ==========  =======
``vq_port``            11,545   7      88 x 88    819.3    56.3     1032.6   15.1     0         0           equal
``vq_front``           19,521   2      105 x 105  219.9    51.0     475.6    18.0     0         0           equal
``vq_sequencer``       47,763   0      158 x 158  288.8    50.9     855.4    20.5     0         0           equal
``vq_order_table``     115,326  160    409 x 409  170.4    30.6     669.2    17.0     0         0           equal
``vq_book``            130,795  333    530 x 530  110.5    32.9     572.2    14.5     0         0           equal
``vq_sketch``          72,507   112    330 x 330  59.2     36.0     638.7    18.6     0         0           equal
``vq_heavy``           141,443  0      248 x 248  323.7    43.1     834.3    17.7     0         0           equal
``vq_pattern``         124,163  72     324 x 324  184.1    36.1     789.3    15.9     0         0           equal
``vq_pdir``            81,359   148    370 x 370  294.5    33.4     799.8    17.2     0         0           equal
``vq_alert``           97,904   16     244 x 244  330.6    44.4     875.2    20.6     0         0           equal
``vq_csr``             22,780   0      110 x 110  354.2    69.1     814.6    18.4     0         0           equal
``vq_throttle``        15,889   12     128 x 128  493.3    49.8     882.5    18.1     0         0           equal
=====================  =======  =====  =========  =======  =======  =======  =======  ========  ==========  =======

At reduced size the heavy-hitter tracker's pane RAMs are below the macro size
and are built from registers, so it has no tiles.

Hold buffers are the instances that hold repair added, counted in the routed
design by ``make pnr-check``. The earlier column is of the layouts of the
earlier RTL with one port clock latency for both corners, the pattern
tracker having had none. The port clock latencies are the earliest and
latest arrival of the core clock at the unit's registers in the routed
design, which the virtual clock ``core_ports`` takes at that corner. Layout
time is that of the flow from the netlist of synthesis to GDS, on the 8-core
machine shared with other layouts and simulations. ``make pnr-check`` took
1 to 7 minutes and ``make pnr-equiv`` 1 to 13 minutes. The ingest port has
more hold buffers than in its earlier layout with a latency per corner
(2,612 against 1,161), since its output register was added. The cause was
not examined.

==================  =============  =============  ===================  ===================  ======
Top                 Hold buffers,  Hold buffers,  Port clock latency,  Port clock latency,  Layout
                    earlier RTL,   later RTL,     WC (ps)              BC (ps)              (min)
                    one latency    per corner
==================  =============  =============  ===================  ===================  ======
``vq_port``         1,984          2,612          114 to 126           64 to 74             2
``vq_front``        10,133         4,637          164 to 189           88 to 108            3
``vq_sequencer``    15,160         5,903          210 to 235           118 to 136           4
``vq_order_table``  23,109         10,981         368 to 478           221 to 297           16
``vq_book``         34,186         10,491         457 to 530           274 to 326           19
``vq_sketch``       25,022         11,002         354 to 413           200 to 245           10
``vq_heavy``        3,522          1,426          361 to 393           210 to 231           8
``vq_pattern``      \-             4,410          328 to 383           189 to 228           \-
``vq_pdir``         27,832         12,844         383 to 450           221 to 275           9
``vq_alert``        21,152         9,156          289 to 326           166 to 187           \-
``vq_csr``          9,968          3,851          186 to 209           104 to 118           4
``vq_throttle``     \-             1,478          157 to 184           88 to 108            \-
==================  =============  =============  ===================  ===================  ======

With ``fakeregfile_128x64`` tiles, the sketch engine alone
(``PNR_TOP=vq_sketch``, 56 tiles) left 7,964 design rule violations after
detailed routing, 86% of them on M4 within 0.3 um of a tile's pin edge. That
count follows from the tile's own geometry (see RAM macros), which is why the
wrappers no longer use it.
