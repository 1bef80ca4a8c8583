Code coverage
=============

Line and branch coverage of the RTL and the cover points of the test plan are
measured with Verilator by ``make coverage``. The requirement is 90% of the
lines and of the branches under ``rtl/``, and a hit on every cover point that
is not excluded with a reason. Testbench, checker and model files are
compiled into the same runs but are left out of the line and branch figures.

Measurement
-----------

Every run of the unit tests is repeated under Verilator exactly as the unit's
make target states it, with the same file list, top module, seed, parameters
and plusargs. The list of runs is read from ``make -n`` of each unit's test
target, so a run added to a ``unit.mk`` is measured without any change to the
coverage scripts. The top-level tests listed under Cover points are run the
same way, and their results must also pass the model check.

Each distinct file list and parameter set is built once with ``--binary
--timing --assert --coverage-line --coverage-user --x-initial unique``, so the
top-level testbench is compiled once and every top-level test runs on that
model. A run that the unit test starts from a random state gets
``+verilator+rand+reset+2``, which randomizes the initial value of every
variable in the build and not only those of the module that the test names. Every run writes its own ``coverage.dat``.
The files are merged with ``verilator_coverage --write`` into
``build/coverage/coverage.dat``, and annotated sources are written to
``build/coverage/annotated``.

Verilator places a line point on each block of procedural statements and a
branch point on each arm of an ``if`` or ``case``. A source line is counted as
covered when any block that contains it was executed, and a branch when its arm
was taken, in any instance and any build. Continuous assignments carry no
point, so they are not part of either figure.

The target fails when a model does not build, a run fails or writes no
coverage data, or no point under ``rtl/`` was recorded. A figure below 90% is
reported but does not fail the target. The summary is printed and kept in
``build/coverage/summary.txt``, and the figures of every file are in
``build/coverage/files.txt``.

Cover points
------------

The cover points are SVA cover properties in the checker ``vq_top_cover``
(``dv/cover``), which is bound into ``vq_top`` and compiled only into the
top-level testbench. They sample the wires between units (slot streams after
the sequencer, the book and the alert engine, port counter increments, the
pulses that feed the interrupt causes, APB and the MAC handshakes), because
unit internals change when a unit is retimed. Eight inputs are unit internals
taken by hierarchical reference in the bind: the payload strobe, VLAN flag,
header length, UDP checksum flag and payload offset of each port's header
parser, the book's re-centering strobe and its crossing test within the
grace.

Verilator's ``get_coverage()`` returns 0, so hits are counted from the
coverage data files. Each run writes the hit count of every cover property,
the counts are summed over the runs, and the report in
``build/coverage/cover.txt`` lists every point with its hits. The target
fails when a point has no hit and is not listed with its reason in
``dv/cover/exclusions.txt``. A name in that file with no cover property is
reported as not measured. A top-level test listed as a known failure still
runs, but its lines, branches and hits are left out, because a hit counts
only when the test passes.

The top-level tests run under this target are ``smoke``, ``errors``,
``dual_loss``, ``silence``, ``port_reset``, ``core_reset``,
``core_reset_frame``, ``line_rate``, ``backpressure``, ``reconfig``,
``seed_switch``, ``crossed``, ``replace_window``, ``stash`` and
``pane_expiry``, all on the reduced build.

Results
-------

The figures below were measured with ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit
     - Lines
     - Branches
   * - ``alert``
     - 471 of 471 (100%)
     - 138 of 138 (100%)
   * - ``book``
     - 540 of 542 (99.6%)
     - 215 of 222 (96.8%)
   * - ``csr``
     - 139 of 141 (98.6%)
     - 72 of 72 (100%)
   * - ``front``
     - 68 of 68 (100%)
     - 48 of 48 (100%)
   * - ``ingest``
     - 148 of 149 (99.3%)
     - 151 of 152 (99.3%)
   * - ``lib``
     - 12 of 12 (100%)
     - 20 of 20 (100%)
   * - ``order``
     - 418 of 418 (100%)
     - 185 of 188 (98.4%)
   * - ``seq``
     - 127 of 127 (100%)
     - 78 of 78 (100%)
   * - ``sketch``
     - 295 of 304 (97.0%)
     - 158 of 158 (100%)
   * - ``top``
     - 5 of 5 (100%)
     - none
   * - ``window``
     - 192 of 192 (100%)
     - 104 of 104 (100%)
   * - Total
     - 2,415 of 2,429 (99.4%)
     - 1,169 of 1,180 (99.1%)

Every one of the 64 cover properties was hit (the test plan lists the counts),
and the three points in the exclusions file are not measured. The run took 20
minutes on 8 cores that were shared with a layout run, against a goal of
about 12 minutes on an idle machine. It was not timed on an idle machine. The
unit test of the RAM wrappers (``make test-ram``) is not part of the run,
because coverage is measured without the macro define, under which the
wrappers are plain register arrays.

The folder ``rtl/window`` holds the participant directory as well as the
window bank, and ``rtl/sketch`` holds the heavy-hitter tracker, so the
figures of those folders include the ``pdir`` and ``heavy`` testbenches.

Exclusions
----------

No line or branch of the RTL is excluded.

Every unit testbench builds under Verilator.
