Verification
============

Every test is one line of a ``tests.list`` file under ``dv/``, a name and a
shell command, and ``make test`` runs them all through ``dv/run_tests.py``. A
test passes when its command exits with 0, prints a line that starts with
``PASS`` and prints no line that starts with ``FAIL``, ``%Error`` or
``%Fatal``. Unit testbenches live in ``dv/units``, the top-level testbench in
``dv/tb`` (one Verilator build of the whole block, the test chosen by
plusarg), and the bound checkers in ``dv/checkers``. Expected values come from
the NumPy model in ``dv/model`` or, for control behaviour, from the
testbench's own prediction from the specification. Every simulation starts
from random register values, drawn from the test's seed. A test that fails
and cannot be fixed at once stays in its list and is named, with its reason,
in ``dv/known_failures.txt``.

Coverage
--------

``make coverage`` runs the whole test list with ``COVERAGE=1`` and then
``make coverage-report``. With the switch on, ``dv/run_tests.py`` hands every
test two environment variables. Each build script appends
``$TF_COVERAGE_FLAGS`` (``--coverage-line --coverage-user``) to its Verilator
command, and each simulation writes its data to its own file in
``$TF_COVERAGE_DIR``, which is ``build/coverage/data/<test>``. A build with
other flags lands in the same folder as the plain one, so switching rebuilds.
``make ci`` runs ``make test COVERAGE=1`` once and then only the report, so
coverage costs no second simulation of the test list.

The report (``dv/coverage_report.py``) merges the data of every passing test
with ``verilator_coverage --write``, writes ``coverage.info`` (lcov) and
annotated sources in ``build/coverage/annotated`` beside it, and prints one
row per file under ``rtl/``, the totals and every cover point. The points
missed are listed with their source line in ``build/coverage/missed.txt``.
Testbenches, checkers and the model are left out of the figure. A file
without any point is listed as such and does not fail the report, because a
file of continuous assignments and instances carries none (tf_dma_intake, for
example).

Verilator's line coverage gives every statement block a point, and every
arm of an ``if`` with an ``else`` and every ``case`` item is such a block.
It counts as branches the two arms of an ``if`` without ``else`` (the empty
arm included) and the two sides of every ``?:``. Continuous assignments carry
no point. A point of a module with several instances is hit when any instance
hits it. The target is 90% of the line points and 90% of the branch points of
``rtl/``, each on its own, and every cover point hit at least once.

The report fails when:

* a figure is below 90% or a cover point is never hit,
* a test of the list has no status from a ``COVERAGE=1`` run, failed, or
  passed without writing a data file (a known failure is listed and its data
  is left out),
* a test that runs no simulation (the model's self-tests, the SymbiYosys proof
  and the AXI checker's self-test) writes data,
* a ``coverage.dat`` appears in the repository root, which happens when a
  simulation runs without its data file name,
* ``verilator_coverage`` fails, a data line cannot be parsed, or a point has a
  type other than line, branch or user,
* an exclusion names a line that no longer reads as written, or excludes
  nothing.

A single test can be run with ``python3 dv/run_tests.py --coverage NAME``.
Its data replaces that test's folder only, so the report then combines it
with the last full run and says which tests have no data.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are the ``cover property`` statements of
the bound checkers in ``dv/checkers``. ``--coverage-user`` turns each one
into a point, and the report lists every one as hit or missed, summed over
all instances and tests. Today these are the two ends of the best-fit max*
segment, ``|a - b|`` at x1 = 22 and at x2 = 58, bound into every
``tf_maxstar``, which ``map_corner_x1_x2`` aims at.

Exclusions
~~~~~~~~~~

A point that no test can reach is excluded in ``dv/coverage_exclusions.tsv``,
one row per point or group with the file, the line, the arm (``*`` for every
point of the line), a piece of the line's text, and the reason. The reason
says why the point is unreachable, for example a parameter value that the
block never uses. A point that is only hard to reach is never excluded. The
report checks that the line still contains the text, so an exclusion goes
stale loudly when the RTL moves.

Result
~~~~~~

The figure of ``make coverage`` over the whole test list has not been
measured yet. The instrumented build of the top-level testbench took more
than 40 minutes on a shared machine, so the first top-level test ran into
the 2,400-second test limit, which counts the build, and the run was
stopped. The figures below come from ``make coverage-report`` over the 59
tests that do not use the top-level testbench build (98 data files), with
the exclusions applied. They leave out every top-level test, so tf_qm,
tf_top and tf_out_stats carry no points yet and do not count in the totals.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - unit tests only
   * - line points of ``rtl/``
     - 90%
     - 99.4% (719 of 723)
   * - branch points of ``rtl/``
     - 90%
     - 98.7% (1,497 of 1,517)
   * - cover points
     - all hit
     - 2 of 2

Instrumented builds and runs are slower than plain ones. On the shared
machine (load average about 30 on 8 cores), with the flags of the test
scripts:

.. list-table::
   :header-rows: 1

   * - step
     - plain
     - instrumented
   * - tf_rr unit testbench build
     - 230 s
     - 328 s
   * - ``rr_ci_seed1`` simulation
     - 3.8 s
     - 3.7 s
   * - top-level testbench build
     - not measured
     - over 40 minutes

Two missed branches are specified behaviour that no unit test reaches: an
iteration cap of 0, which acts as 1, and a CRC length above 24, which acts as
24 (the clamps in tf_eng_seq and tf_itc).
