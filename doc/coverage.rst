Code coverage
=============

Line and branch coverage of the RTL is measured with Verilator by ``make
coverage``. The requirement is 90% of the lines and of the branches under
``rtl/``. Testbench, checker and model files are compiled into the same runs
but are left out of every figure.

Measurement
-----------

Every run of the unit tests is repeated under Verilator exactly as the unit's
make target states it, with the same file list, top module, seed, parameters
and plusargs. The list of runs is read from ``make -n`` of each unit's test
target, so a run added to a ``unit.mk`` is measured without any change to the
coverage scripts. Two top-level tests on the reduced build (``smoke`` and
``errors``) are run the same way, and their results must also pass the model
check.

Each distinct file list and parameter set is built once with ``--binary
--timing --assert --coverage-line --x-initial unique``. A run that the unit
test starts from a random state gets ``+verilator+rand+reset+2``, which
randomizes the initial value of every variable in the build and not only those
of the module that the test names. Every run writes its own ``coverage.dat``.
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
     - 402 of 403 (99.8%)
     - 136 of 136 (100%)
   * - ``book``
     - 504 of 506 (99.6%)
     - 203 of 210 (96.7%)
   * - ``csr``
     - 128 of 131 (97.7%)
     - 74 of 74 (100%)
   * - ``front``
     - 68 of 68 (100%)
     - 48 of 48 (100%)
   * - ``ingest``
     - 148 of 149 (99.3%)
     - 151 of 152 (99.3%)
   * - ``lib``
     - 8 of 8 (100%)
     - 12 of 12 (100%)
   * - ``otable``
     - 195 of 200 (97.5%)
     - 116 of 118 (98.3%)
   * - ``seq``
     - 121 of 121 (100%)
     - 76 of 76 (100%)
   * - ``sketch``
     - 199 of 199 (100%)
     - 110 of 110 (100%)
   * - ``top``
     - 5 of 5 (100%)
     - none
   * - ``window``
     - 161 of 161 (100%)
     - 100 of 100 (100%)
   * - Total
     - 1,939 of 1,951 (99.4%)
     - 1,026 of 1,036 (99.0%)

The folder ``rtl/window`` holds the participant directory as well as the
window bank, and ``rtl/sketch`` holds the heavy-hitter tracker, so the
figures of those folders include the ``pdir`` and ``heavy`` testbenches.

Exclusions
----------

No line or branch of the RTL is excluded.

Every unit testbench builds under Verilator. The test plan's cover points are
not measured by this target.
