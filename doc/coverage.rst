Code coverage
=============

Line and branch coverage of the RTL and the cover points of the test plan are
measured with Verilator by ``make coverage``. The requirement is 90% of the
lines and of the branches under ``rtl/``, and a hit on every cover point that
is not excluded with a reason. Testbench, checker and model files are
compiled into the same runs but are left out of the line and branch figures.

Measurement
-----------

The coverage runs are the test targets themselves. ``make coverage`` runs
each unit and top-level test target with ``SIM=verilator`` in its own build
folder, ``build/coverage``, so every run keeps the file list, top module,
seed, parameters and plusargs that its make target gives it. A top-level
test still generates its stimulus and must pass the model check. How a test
target takes the simulator, and what a new test must do to be measured, is
described in *Top-level test harness*, sections Test targets and the
simulator and Adding a test.

Every unit test target is run except those listed in ``COVERAGE_SKIP`` of
``dv/coverage/coverage.mk``, and every top-level test is run, the full-size
ones included. The list and the reason for each entry are given under
Exclusions.

The top-level tests that were once left out for CI time cost little under
Verilator with the loops unrolled. Each was timed alone with ``make
SIM=verilator BUILD=build/coverage test-top-<name>``, two at a time on a
shared machine, with its testbench model already built. ``throughput_full``
takes 172 s, ``line_rate_full`` 25 s, ``clean`` 15 s, ``throughput`` 14 s,
``suspect`` 11 s, ``smoke_full`` 10 s, ``apb_stress`` 7 s,
``resync_inflight`` 7 s, ``core_reset_slow_sink`` 6 s, ``resync_loss`` 4 s,
``resync_replay`` 3 s and ``registers`` 3 s, about 280 s in all. The full
build of the testbench, which the three full-size tests share, takes 183 s
to 186 s to compile with two threads, against 170 s for the reduced build.
``throughput_full`` starts with the first jobs, so that its build and run
end well before the alert engine's unit test, the last job of CI.

Each distinct file list, top module and parameter set is built once with
``--timing --assert --coverage-line --coverage-user --x-initial unique``, and
every run of that model reuses it, so the top-level testbench is compiled
once for all top-level tests. Each test target is one job, and as many run
at a time as there are jobs. The top-level testbench is built first, and the
top-level runs wait for it. A unit test builds its own models in its job as
its runs first need them. The tests of the order table, which has five
models, and of the pattern tracker are the longest jobs and start first. The top-level testbench is also built with
``--unroll-count 1024 --unroll-stmts 1000000``. Its control unit's read
multiplexer is a loop of 32 by 384 steps, which the model otherwise runs
step by step at every clock edge of the testbench. Unrolled, the top-level
runs take about a sixth of the time and hit the same points.
Models are compiled at ``-O1``, except that a
generated file of 4 MB or more is compiled at ``-O0``, because the order
table testbench's test program becomes a single function of about 150,000
lines, which takes gcc over ten minutes at ``-O1``. A run that the unit test
starts from a random state gets ``+verilator+rand+reset+2``, which randomizes
the initial value of every variable in the model and not only those of the
module that the test names. Every run writes its own data file, and the files
are merged with ``verilator_coverage --write`` into
``build/coverage/coverage.dat``. Annotated sources are written to
``build/coverage/annotated``.

Verilator places a line point on each block of procedural statements and a
branch point on each arm of an ``if`` or ``case``. A source line is counted as
covered when any block that contains it was executed, and a branch when its arm
was taken, in any instance and any build. Continuous assignments carry no
point, so they are not part of either figure.

The report is made from the merged data alone. The target fails when a test
fails under Verilator or writes no coverage data, when no line or no branch
point under ``rtl/`` was recorded, when a folder of ``rtl/`` that holds design
files has no data, or when the line or branch figure is below 90%. The summary is
printed and kept in ``build/coverage/summary.txt``, the figures of every file
are in ``build/coverage/files.txt``, and the log of every test target is in
``build/coverage/log``.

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

Three points leave no mark in the design and are counted by the testbench.
The MAC bus-functional model collects the bytes of every frame that it
delivers whole and checks its headers as the block's header checks would,
apart from the address filter (EtherType after an optional tag, IPv4
version and header length, UDP protocol, no fragment, IP header checksum,
IP and UDP lengths that agree and fit in the frame, and no frame error). Such
a frame hits ``c_frame_padding`` when bytes follow its IP datagram and
``c_frame_empty_payload`` when its UDP length is 8. The model also records
each message's position in its frame (0 to 45), which the testbench carries
from the merge to the alert record that the message raised. The covergroup
``cg_alert_position`` in ``tb`` samples port and position at every alert
record, and its cross ``c_alert_frame_position`` has 92 bins.

Verilator's ``get_coverage()`` returns 0, so hits are counted from the
merged data. The report takes every cover property and every covergroup
cross declared in its sources (the files of ``dv/cover``, ``dv/tb/tb.sv``
and ``dv/tb/vq_tb_mac.sv``), sums the hits of each property and of each
bin over the runs, and lists them in ``build/coverage/cover.txt``. The target
fails when a declared property or cross has no data, or when a property or
a bin of a cross has no hit and its point is not listed with its reason in
``dv/cover/exclusions.txt``. A point of the test plan that is listed in that
file and is declared nowhere is reported as excluded and not measured. A
test listed as a known failure still runs, but its lines, branches and hits
are left out, because a hit counts only when the test passes.

``make coverage-report`` makes the report alone from the runs already in
``build/coverage``, over the tests named in ``COVERAGE_TESTS``. With a subset
of the tests its line and branch figures fall short, and only its cover point
counts are of use.

Results
-------

The figures below were measured with ``make coverage`` in one run of
``.ci/run`` on a clean clone, with every top-level test run under coverage.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit
     - Lines
     - Branches
   * - ``alert``
     - 524 of 524 (100%)
     - 176 of 176 (100%)
   * - ``book``
     - 612 of 612 (100%)
     - 268 of 276 (97.1%)
   * - ``csr``
     - 169 of 170 (99.4%)
     - 84 of 84 (100%)
   * - ``front``
     - 72 of 72 (100%)
     - 52 of 52 (100%)
   * - ``ingest``
     - 166 of 167 (99.4%)
     - 161 of 162 (99.4%)
   * - ``lib``
     - 41 of 41 (100%)
     - 21 of 22 (95.5%)
   * - ``order``
     - 450 of 450 (100%)
     - 189 of 192 (98.4%)
   * - ``pattern``
     - 499 of 499 (100%)
     - 168 of 168 (100%)
   * - ``seq``
     - 128 of 128 (100%)
     - 78 of 78 (100%)
   * - ``sketch``
     - 321 of 330 (97.3%)
     - 158 of 158 (100%)
   * - ``throttle``
     - 262 of 263 (99.6%)
     - 102 of 102 (100%)
   * - ``top``
     - 5 of 5 (100%)
     - none
   * - ``window``
     - 191 of 191 (100%)
     - 108 of 108 (100%)
   * - Total
     - 3,440 of 3,452 (99.7%)
     - 1,565 of 1,578 (99.2%)

Every one of the 176 cover properties was hit: the 118 of ``vq_top_cover``
(54 of them the pattern tracker's), the 54 of the throttle controller's
``vq_throttle_cover``, the testbench's ``c_frame_padding`` and
``c_frame_empty_payload``, and the gateway model's ``c_gateway_held_at_reset``
and ``c_gateway_long_stall``. The throttle controller's points are bound into
the controller, so its unit test counts them beside the top-level tests. The
testbench's cross ``c_alert_frame_position``, two ports by 46 message
positions, had all 92 bins hit. The run of ``make ci`` that measured them
took 27.5 minutes on 8 cores with nothing else running. The alert engine's
and the throttle controller's unit tests are made of one target per
simulation, so that their models are built side by side under coverage.

The folder ``rtl/window`` holds the participant directory as well as the
window bank, and ``rtl/sketch`` holds the heavy-hitter tracker, so the
figures of those folders include the ``pdir`` and ``heavy`` testbenches.

Exclusions
----------

No line or branch of the RTL and no cover point is excluded. An exclusion would be a line
``rtl/<file>:<line> <reason>`` in ``dv/cover/exclusions.txt``, which takes
the line's points out of both figures and is listed in the summary.

Every top-level test is run. The test targets below are not run by ``make
coverage``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Tests
     - Reason
   * - ``test-model``
     - self-test of the reference model, no RTL
   * - ``test-regs``
     - check of the C register header, no RTL
   * - ``test-ram``
     - compiles the simulation models of the register-file macros, which are
       not design

Every unit testbench builds under Verilator.
