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
above 64             ``fakeregfile_128x64``      one, or 2^n words of 32 bits or
                                                 fewer under the write mask
===================  ==========================  ===============================

Tiles are placed side by side for width and in banks for depth. The write
port decodes the bank and drives the mask of the addressed word, so a packed
row is never read back before a write. The read port enables only the
addressed bank and registers its bank and word, and every tile holds its
output while it is not read, so the word of the last read stays selected.
The read latency of each wrapper is unchanged: with ``READ_LATENCY`` 2 the
macro output and the bank multiplexer form the second cycle, and
``vq_ram_dc`` keeps its registered read. A read and a write of the same
address in one cycle return the old contents, as in the behavioural model.

The macros' Liberty files give a read clock-to-output delay of 218 ps and
setup and hold times of 50 ps on every input, at both corners. Synthesis keeps
each tile as an instance with that timing. The simulation models in
``rtl/lib/macros`` (listed in ``macros.f``) are used with the netlist and
with the define. A random comparison of both wrappers against a behavioural
array, for depths from 40 to 524,288 words and widths from 16 to 2,304 bits,
found no difference.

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

``make synth`` synthesizes every unit top whose source is present alone, with
the full-size package and its own file list, and then ``vq_top`` from
``rtl/vq_full.f``. It fails while a unit of ``vq_top`` has no source yet, so
the whole design is always part of a passing run. Each top gets a netlist,
reports and a summary in ``build/synth/<top>``, and the table of all tops
goes to ``build/synth/summary.txt``.

Slacks are those of the netlist at the slow corner with ideal clocks and wire
loads by fan-out, before any repair by layout. Synthesis builds buffer trees
on wide fan-out itself, so those are counted. A unit's ports carry the port
budgets above, so a slack that starts at an input of a unit is 30% of the
period tighter than it will be behind a register of its neighbour. The
register-to-register column leaves such paths out. The last column is the
synthesis tool's own estimate of the worst slack after layout, for the
whole top.

====================  =======  =========  ===========  ======  ========  ==========  ======  ============  ==========
Top                   Cells    Registers  Area (um2)   Macros  Core,     Core,       MAC     Estimate      Measured
                                                               all (ps)  registers   (ps)    after         by
                                                                         (ps)                layout (ps)
====================  =======  =========  ===========  ======  ========  ==========  ======  ============  ==========
``vq_port``           10,705   2,765      2,217        7       685.9     927.6       382.2   132           make synth
``vq_book``           221,842  25,246     762,916      2,664   -115.3    -115.3      \-      44            make synth
``vq_window_bank``    16,566   3,001      64,160       224     -84.3     -84.3       \-      17            make synth
``vq_pdir``           111,444  22,990     369,313      1,280   -1,135.4  -959.7      \-      -858          make synth
``vq_sketch``         92,520   21,082     260,587      896     -393.8    -36.6       \-      36            make synth
``vq_heavy``          799,687  186,048    114,975      0       -428.6    -196.8      \-      -101          make synth
``vq_alert``          104,928  28,953     \-           832     -114.8    -114.8      \-      6             make synth
``vq_csr``            19,648   5,432      \-           0       13.8      13.8        \-      37            make synth
``vq_front``          19,625   \-         \-           \-      34        \-          \-      \-            make synth
``vq_sequencer``      43,941   \-         \-           \-      10        \-          \-      39            make synth
====================  =======  =========  ===========  ======  ========  ==========  ======  ============  ==========

Area includes the macros, at 275.2 um2 for each 128 x 64 tile. ``vq_window_bank``
is timed at its default parameters, one lane of 4,096 words. A dash is a
figure that was not recorded. The rows of ``vq_book``, ``vq_window_bank``,
``vq_pdir``, ``vq_sketch`` and ``vq_heavy`` are from an earlier state of their
RTL. Those units were pipelined since, and their own runs of ``make synth``
then missed the clock by 91 to 140 ps on 29- to 32-bit carry chains, with the
estimate after layout met, but the table was not rebuilt from those runs.
``vq_order_table`` has not been synthesized alone. The whole ``vq_top`` at
full size has not completed synthesis: one run was stopped by the machine's
memory limit while other jobs ran.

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
- every signal and clock net of two pins or more is routed, with no wiring
  fault and no design rule violation in the router's own check;
- the routed netlist is proved equal to the RTL, with the macros compared at
  their pins;
- the synthesized netlist passes the top-level test ``smoke``
  (``PNR_GATE_TEST``), run by the testbench's own recipe on the netlist with
  the cell models of the platform and the macro models;
- the synthesized netlist, started with every register unknown, leaves reset
  with every control output of ``vq_top`` known on each of the 40,000 core
  cycles after the release (``syn/vq_reset_check.sv``).

For the netlist test, ``vq_front`` is kept as a module with its ports, so the
merge output is found in the netlist at ``u_front.merge_slot_o`` and
``u_front.merge_valid_o``. The testbench must watch the merge there, because
the top-level wire ``merge_slot`` is not kept by name in a netlist.

The whole reduced ``vq_top`` has not been laid out yet. The ingest port
(``PNR_TOP=vq_port``, reduced build, 14,124 cells and 7 tiles on a die of
7,400 um2) has passed the layout, both corners and the proof of the routed
netlist:

============================  =========  ===============================================
Figure                        Value      Measured by
============================  =========  ===============================================
setup slack at WC             790.0 ps   make pnr-check PNR_TOP=vq_port
hold slack at WC              27.2 ps    make pnr-check PNR_TOP=vq_port
setup slack at BC             880.4 ps   make pnr-check PNR_TOP=vq_port
hold slack at BC              15.0 ps    make pnr-check PNR_TOP=vq_port
unrouted nets                 0          make pnr-check PNR_TOP=vq_port
design rule violations        0          make pnr-check PNR_TOP=vq_port
routed netlist against RTL    equal      make pnr-equiv PNR_TOP=vq_port
============================  =========  ===============================================

The netlist test and the reset check need ``vq_top`` and have not run.

The sketch engine (``PNR_TOP=vq_sketch``, 56 tiles of 128 x 64) does not
route clean yet. Detailed routing left 7,964 design rule violations, 86% of
them on M4 within 0.3 um of a tile's left or right edge, where the signal
pins sit between the tile's own supply rails. With halos of 10 um and a
utilization of 25%, about 4,400 remained after 13 iterations, when the run
was stopped.
Layout of the blocks with many 128 x 64 tiles needs a change of pin access
or of the power grid over the tiles before ``make pnr`` can pass.
