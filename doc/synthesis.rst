Synthesis and layout
====================

Voltaic-QSD is synthesized at full size for the ASAP7 PDK and timed at the
slow corner against the clocks of the interface specification. Layout runs on
the reduced build, whose sizes are listed in the interface specification, to
routed GDS at both corners. The commands behind each step are described in
``tools/README.rst``.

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

With seed 1 each build compared 1,300,017 cycles of read output and found no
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

The timing exceptions and their reasons:

==================================  ==========================================================
Exception                           Reason
==================================  ==========================================================
``set_max_delay`` of one period of  Every crossing goes through the synchronizer wrapper or
the receiving clock, clock latency  the message FIFO. The limit keeps the bits of a Gray
left out, between every pair of     pointer within one capture edge of each other, and keeps
clocks                              the quasi-static port settings (destination addresses and
                                    port) ordinary short paths into the MAC domain.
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

Synthesis optimizes register-to-register paths as if they were 8% longer
than they are. Without that margin it sizes a block to its own estimate of
the layout and trades the rest of the period for area, undoing fast adders,
and unit netlists landed up to 190 ps either side of the clock from one run
to the next. The reported slack is against the clock itself.

Slacks are those of the netlist at the slow corner with ideal clocks and wire
loads by fan-out, before any repair by layout. Synthesis builds buffer trees
on wide fan-out itself, so those are counted. A unit's ports carry the port
budgets above, so a slack that starts at an input of a unit is 30% of the
period tighter than it will be behind a register of its neighbour. The
register-to-register column leaves such paths out. The estimate column is the
synthesis tool's own estimate of the worst slack after layout. Every figure
below was measured by ``make synth`` on the present RTL.

====================  =========  =========  ===========  ======  ========  ==========  ======  ============
Top                   Cells      Registers  Area (um2)   Macros  Core,     Core,       MAC     Estimate
                                                                 all (ps)  registers   (ps)    after
                                                                           (ps)                layout (ps)
====================  =========  =========  ===========  ======  ========  ==========  ======  ============
``vq_port``           10,716     2,765      2,216        7       700.5     907.6       373.6   246
``vq_front``          20,241     5,589      10,544       32      127.5     127.5       \-      8
``vq_sequencer``      45,104     12,517     11,530       16      148.7     148.7       \-      22
``vq_order_table``    366,491    37,765     1,343,527    5,632   25.5      25.5        \-      14
``vq_book``           395,416    25,335     1,271,984    5,328   22.3      22.3        \-      41
``vq_window_bank``    24,062     2,857      106,232      448     44.6      44.6        \-      12
``vq_pdir``           177,383    22,529     567,956      2,368   3.4       3.4         \-      -12
``vq_sketch``         119,462    20,266     428,669      1,792   -274.3    37.5        \-      8
``vq_heavy``          228,022    40,870     47,824       66      144.0     144.0       \-      55
``vq_alert``          126,087    28,600     401,436      1,664   31.0      31.0        \-      41
``vq_csr``            19,960     5,453      3,436        0       140.9     140.9       \-      9
``vq_top``            1,520,655  204,460    4,091,483    16,912  -175.0    3.4         177.1   \-
====================  =========  =========  ===========  ======  ========  ==========  ======  ============

Area includes the macros, at 229.3 um2 for each 64 x 64 tile.
``vq_window_bank`` is timed at its default parameters, one lane of 4,096
words, and is also part of ``vq_pdir`` and ``vq_sketch``. The worst path of
``vq_sketch`` starts at its slot input, which comes from a register in
``vq_top``. The worst path of ``vq_top`` runs from ``penable_i`` under the
input budget through the control unit's access-phase write strobe, which
drives 652 loads and is timed with the wire estimate of the whole die. The
same path has 286 ps of slack in ``vq_csr`` alone. The MAC column of ``vq_top`` is the worse of
the two MAC clocks, which are alike. The whole design has no estimate after
layout, because it is timed as written rather than synthesized.

Layout
------

``make pnr`` synthesizes the reduced build from ``rtl/vq_reduced.f`` with the
same constraints, then runs the flow of OpenROAD-flow-scripts with
``syn/config.mk`` from the netlist to GDS. ``PNR_TOP`` names a unit top to lay
out one unit alone, with its own file list and the reduced package. The
flow's settings that are not the platform's defaults:

========================  =====================  ====================================================
Setting                   Value                  Reason
========================  =====================  ====================================================
``CORNERS``               WC BC                  sign-off at both corners, WC for optimization
``CORE_UTILIZATION``      35%                    room for the macros' halos and the repair buffers
``PLACE_DENSITY``         0.55
``MACRO_PLACE_HALO``      2 um by 2 um           the tiles are 8 um wide, so the default wastes area
``HOLD_SLACK_MARGIN``     20 ps                  the macros' 50 ps hold is met only narrowly at BC
``PRE_`` and              ``unplaced.sdc``,      recovery and removal are left out before placement
``POST_FLOORPLAN_TCL``    ``placed.sdc``
========================  =====================  ====================================================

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
  40,000 core cycles after the release (``syn/vq_reset_check.sv``).

``make pnr`` synthesizes afresh and runs every check even when one fails.
``make pnr-check`` and ``make pnr-equiv`` reuse the netlist and the finished
stages of the flow while the netlist and constraints are unchanged.

For the netlist test, ``vq_front`` is kept as a module with its ports. A
netlist keeps no wire named ``merge_valid`` or ``merge_slot``, which the
testbench watches, so the copy of the netlist under test gets both, driven
from ``u_front.merge_valid_o`` and ``u_front.merge_slot_o``.

Results
~~~~~~~

The reduced ``vq_top`` is 578,795 cells, 157,089 of them registers, and 785
tiles after synthesis (``make pnr-synth``), far past the 40,000 cells above
which the specification allows a block to be laid out unit by unit. It is
laid out whole, because that also routes the wiring between the units, and
unit by unit where the whole does not finish. The netlist tests ran on the
RTL of the time and passed:

============================================  ==========================  ==========================
Figure                                        Value                       Measured by
============================================  ==========================  ==========================
top-level test ``smoke`` on the netlist       passed                      make pnr-gates
control outputs known after reset from X      on all 40,000 cycles        make pnr-reset
============================================  ==========================  ==========================

The layout of the whole reduced ``vq_top``, with an earlier state of the
RTL, has not finished. On a die of
887 x 887 um it was placed and its clock tree built (``make pnr-layout``).
After the repair that follows the clock tree, the worst setup slack at WC was
-20.2 ps on three endpoints in ``u_alert.u_state``, with 21,179 hold buffers.
Global routing left 14,509 tracks of overflow on 10,301 gcell edges after 30
iterations, most of them in a region of about 100 x 240 um at the top of the
die, whose cause has not been analysed. The run was stopped in the repair
after global routing, so there is no routed figure, no sign-off and no proof
of the whole.

Units laid out alone with the reduced package, the present RTL (arrays of
more than 64 words in 64 x 64 tiles) and synthesis with its 8% margin.
Each was run by ``make pnr PNR_TOP=<top>``. Slacks, unrouted nets and
violations are from its ``make pnr-check PNR_TOP=<top>``, and the proof
from its ``make pnr-equiv PNR_TOP=<top>``:

==================  =======  =====  =========  =======  =======  =======  =======  ========  ==========  =======
Top                 Cells    Tiles  Die (um)   Setup    Hold     Setup    Hold     Unrouted  Violations  Routed
                                               WC (ps)  WC (ps)  BC (ps)  BC (ps)  nets                  netlist
==================  =======  =====  =========  =======  =======  =======  =======  ========  ==========  =======
``vq_book``         140,870  333    530 x 530  -28.0    43.1     541.9    20.1     0         0           equal
``vq_port``         10,716   7      86 x 86    798.2    27.8     884.5    14.8     0         0           equal
``vq_front``        19,356   2      105 x 105  67.1     44.8     538.3    21.7     0         0           equal
``vq_csr``          19,959   0      103 x 103  353.7    46.7     591.3    38.0     0         0           equal
``vq_sequencer``    47,614   0      158 x 158  277.8    49.7     914.9    22.1     0         0           equal
``vq_alert``        80,972   16     227 x 227  286.9    38.9     576.4    17.1     0         0           equal
``vq_pdir``         77,842   148    368 x 368  158.2    44.8     748.8    18.9     0         0           equal
``vq_order_table``  115,541  160    409 x 409  229.9    35.6     776.7    17.2     0         0           equal
==================  =======  =====  =========  =======  =======  =======  =======  ========  ==========  =======

Cells and tiles are those of synthesis (``make pnr-synth PNR_TOP=<top>``),
before the buffers of layout. Every port of these units has a minimum and a
maximum delay in the final SDC. The proofs compare the tiles at their
pins.

The book misses setup at WC by 28.0 ps, so its ``make pnr-check`` fails.
The worst path runs from the slot input (``slot_i[430]``) to the read enable
of a tile of ``u_header.u_header_ram`` and carries about 850 ps of hold
buffers. The book's clock tree reaches its registers and tiles about 410 ps
after the clock port at BC (425 ps at WC), while an input may change 87 ps
after the edge, so hold repair delays every input path by about the
difference. The routed netlist of ``make pnr-layout PNR_TOP=vq_book`` holds
47,748 hold buffers. Inside ``vq_top`` the same inputs come from registers
behind a clock tree of similar delay, so these buffers follow from laying
out a unit alone with port delays taken from the ideal clock edge.
Referring the port delays of a unit to the clock at its registers would
remove them, and has not been done. The register-to-register path from
``u_side.op2_q`` to ``u_side.res3_q``, which missed by 163.5 ps with the
netlist before the synthesis margin, no longer appears among the failing
paths.

The number of hold buffers grows with the delay of the clock tree. At BC
the clock reaches the registers 56 ps after the port in ``vq_port``, 98 to
241 ps in the front end, control unit, sequencer, alert engine, participant
directory and order table, and 409 ps in the book, and their routed
netlists hold 356, 3,041 to 20,630 and 47,748 hold buffers. The clock
delays are those of the hold paths of ``make pnr-check`` and the counts
those of the netlists of ``make pnr-layout``.

The heavy-hitter tracker (``vq_heavy``) has not been laid out with this RTL.

The sketch engine (``PNR_TOP=vq_sketch``, 69,506 cells and 112 tiles on a
die of 328 x 328 um) passed with 64 x 64 tiles and the netlist of the
synthesis before its margin: setup slack 48.3 ps and hold slack 29.4 ps at
WC, 693.7 ps and 18.0 ps at BC, no unrouted net and no violation, and the
routed netlist equal to the RTL (``make pnr PNR_TOP=vq_sketch``).

With ``fakeregfile_128x64`` tiles, the sketch engine alone
(``PNR_TOP=vq_sketch``, 56 tiles) left 7,964 design rule violations after
detailed routing, 86% of them on M4 within 0.3 um of a tile's pin edge. That
count follows from the tile's own geometry (see RAM macros), which is why the
wrappers no longer use it.
