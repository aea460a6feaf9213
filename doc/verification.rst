Verification
============

The RTL is checked three ways. Simulation tests are registered in the
``tests.list`` files under ``dv/`` and run by ``make test``. Every unit has a
bound checker in ``dv/checkers`` whose concurrent assertions run in every
simulation that contains the unit. SymbiYosys proofs under ``dv/formal`` run
by ``make formal``, which is part of ``make ci``.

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

Scheduler monitor
-----------------

The top-level testbench binds a passive monitor, ``tf_tb_sch_mon``
(``dv/tb/tf_tb_sch_mon.sv``), to the ports of tf_sch and looks at nothing
inside it. The monitor logs every engine dispatch (``sch_job_valid`` with
``sch_job_slot`` and the job word), the first cycle of ``eng_slot_started``
of every slot, every cancel an engine takes (``sch_cancel_valid`` with
``eng_cancel_ready``) and every job handed back to tf_qm (``sch_return_valid``
with ``sch_return_ready``). It tracks the job in each slot and the job that
started last on each engine, so a cancel is charged to the job that was
running on its engine when the cancel was taken. The monitor only records,
and a test decides what to check. Today ``dr_latency_pair`` and
``dr_harq_preempt`` read the log. The second applies the rules below, except
the two on the totals, and checks that the HARQ job is preempted exactly once.

``dr_latency_pair`` (DR-11, seeds 1 and 2 as ``dr_latency_pair`` and
``dr_latency_pair_s2``) posts one latency-class K = 1,024 job on each of
queues 0 and 1, in two rounds, while queues 2 to 7 keep every slot filled
with K = 6,144 jobs. From the log it checks that:

* every cancel empties a dispatched job that has not started and is not
  latency class, on an engine where another job has started,
* no running job sees more than one cancel on its engine,
* the jobs returned to tf_qm are the cancelled ones, in order and with their
  job words unchanged,
* every job is dispatched once, plus once for each time it was preempted,
  with the same job word each time,
* at least one preemption happens, so the rule is exercised, and there are
  no more preemptions than latency jobs.

The reloads on the AXI bus give a second view. Latency jobs are read once,
and a queue never has more reloads than preemptions of its jobs (fewer when a
job is cancelled before its load begins). The test also checks that both
latency jobs of a round complete and that the first does so within 16,000
cycles of its doorbell.

A cancel that lands after the running job has already left its slot is
still charged to that job, because the scheduler decided it while the job
ran. The test prints how many cancels did so. The number of preemptions of
one displaced job is printed but not bounded, because a returned job may be
preempted again during a later running job, which the specification allows.

Coverage
--------

``make coverage`` runs the whole test list with ``COVERAGE=1`` and then
``make coverage-report``. With the switch on, ``dv/run_tests.py`` hands every
test two environment variables. Each build script appends
``$TF_COVERAGE_FLAGS`` (``--coverage-line --coverage-user``) to its Verilator
command, and each simulation writes its data to its own file in
``$TF_COVERAGE_DIR``, which is ``build/coverage/data/<test>``. A build with
other flags lands in the same folder as the plain one, so switching rebuilds.
``make coverage-report`` only reads the data, so the report of a
``make test COVERAGE=1`` run needs no second simulation of the test list.
Coverage is not yet part of ``make ci``, because the instrumented top-level
tests have not been timed in a whole run.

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

Register limits
---------------

A queue iteration cap of 0 acts as 1 and a CRC length above 24 acts as 24.
The random tests never draw these values, so two tests aim at them. Both
check the status, the half-iteration count, the hard decisions and the LLRs
against the model bit-exact, and the engine testbench also checks every
extrinsic. tf_qm puts the acting values into the settings snapshot, so
through the registers only tf_qm sees the raw values. The engine clamps them
again, and the engine testbench reaches those clamps by writing the snapshot
fields directly.

.. list-table::
   :header-rows: 1

   * - test
     - values written
     - jobs
   * - ``tf_eng_limits``
     - queue cap 0 and CRC lengths 25 and 31 in the settings snapshot
     - 11 jobs of both codes, K = 320 to 2,048: cap 0 alone, under a
       descriptor cap of 2 and under one of 15, CRC and both early
       termination modes, jobs that stop on the CRC and jobs that end
       with CRC_FAIL
   * - ``top_decode_limits``
     - DECODE with cap 0 and CRC_LENGTH 25 and 31, on five queues
     - 13 jobs of both codes, K = 320 to 2,048, circular-buffer and
       natural-order input, with the same mix

The jobs were chosen by running the model with four wrong readings of the
rules as well (a cap of 0 read as 2 or as 15, a length above 24 taken
literally or as 0). Each of them changes the status or the half-iteration
count of at least one job of each test. The model applies the rules in
``QueueSettings.from_registers``, ``effective_cap`` and ``decode``, and
``model_job`` checks them through ``jobs.run``.

``python3 dv/run_tests.py --coverage tf_eng tf_eng_limits`` gives the data of
both engine tests. Merged, they hit 41 of the 42 points of tf_eng_seq.v
against 39 for tf_eng alone. The two points that only tf_eng_limits hits are
conditional branches at lines 71 and 74, and the one left is the excluded
unused-state arm. In tf_itc.v the conditional branch at line 82 is still
missed with both tests. ``top_decode_limits`` has not been run with
coverage, because that needs the instrumented top-level build.

CRC polynomial above the length
-------------------------------

The CRC uses the L low coefficients of the queue's polynomial, with x^L
implied. CRC_POLY keeps bits 23:0 as written and CRC_LENGTH bits 4:0, so the
field can hold coefficients at and above L, and these must have no effect.
A register that kept them would differ from the specified one only after a
last bit whose feedback is 1. For a word that passes the specified check,
that happens only when the L low coefficients are all zero. Then G(x) = x^L, every word of L bits or more
passes, and a word that ends in 1 tells the two readings apart. The tests
therefore use such polynomials as well as ordinary ones with bits above L.

.. list-table::
   :header-rows: 1

   * - test
     - values written
     - jobs
   * - ``model_crc``
     - polynomials with bits at and above L, for L = 1 to 23
     - the register against long division by x^L plus the L low
       coefficients, CRC attachment and check, G(x) = x^L with words that
       end in 1, and the fields that ``QueueSettings.from_registers`` keeps
   * - ``tf_eng_crc_poly``
     - polynomials with bits at and above L in the settings snapshot, L = 0
       to 23
     - 15 jobs of both codes, K = 384 to 2,048, CRC and both early
       termination modes: four with zero low coefficients, seven that pass
       the CRC with odd and even polynomials, three that end with CRC_FAIL,
       and L = 0 with a full polynomial
   * - ``top_decode_crc_poly``
     - CRC_POLY with bits above L and above 23, CRC_LENGTH with bits above
       4, CRC_INIT with bits above L and above 23, on eight queues, each read
       back after the write (``+crc_readback``)
     - 15 jobs of both codes, K = 384 to 2,048, circular-buffer and
       natural-order input: six with zero low coefficients and words that
       end in 1, the others passing and failing the CRC, and L = 0

Both decode tests check the status, the half-iteration count, the hard
decisions and the LLRs against the model bit-exact, and the engine
testbench also checks every extrinsic. The jobs were also run through the
model with the polynomial field unmasked. Each job with zero low
coefficients then changes its status or its half-iteration count, and the
other jobs keep theirs.

Formal proofs
-------------

Each proof is a harness that instantiates one unit at small sizes, drives its
inputs freely within the protocol of its neighbours and checks the unit's
ordering, ownership and loss rules. Yosys reads the harness through
``read_slang``, which takes immediate assertions but not sequences, so the
harness writes every rule as a plain assertion over its own bookkeeping. The
same rule is written again as a concurrent assertion in the unit's checker
(``tf_fifo_chk``, ``tf_sch_chk``, ``tf_qm_cpl_chk``), so every simulation
checks it at the block's sizes too.

``make formal`` runs every ``.sby`` file under ``dv/formal`` with two proofs
at a time and prints one line per proof with its engine, its bound and its run
time. It fails when a proof fails, when it does not finish within
``FORMAL_TIMEOUT`` (900 s) or when a tool is missing, because an undecided
proof is not a pass. A bounded proof (``bmc``) covers every trace from reset up
to its depth and nothing beyond it. An unbounded one (``abc pdr`` or
k-induction) covers every reachable state.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and sizes
     - rules
     - engine, bound
   * - fifo
     - tf_fifo, 8 bits wide, depths 1, 3 and 4, free pushes, pops and clears
     - every pushed word is popped once, in push order, and the count and both
       flags follow a reference queue of the same depth
     - abc pdr, unbounded
   * - ilv
     - tf_ilv_net, 3 lanes, 2 banks, FIFO depth 4
     - a solver-chosen entry is written once, at the pop its order predicts,
       with its data, and no FIFO overflows (doc/interleaver.rst)
     - smtbmc, k-induction at depth 4
   * - sch
     - tf_sch at 2 queues and one engine (two slots), decode jobs only, with
       the encoder and the demap job unit busy
     - progress and the deficit floor as below, dispatch into an empty slot
       only, one pop per cycle, and ownership: a popped job reaches its slot
       before the next pop, the job dispatched is the job popped, no job is in
       two slots, and the job that goes back to its queue is the cancelled one
     - abc bmc3, depth 23
   * - cpl
     - tf_qm_cpl with jobs of queues 0 and 1, entries 0 to 7, rings of 1 to
       8 slots, free requests, DMA stalls and responses
     - a handle is freed once and only while the writer owns it, every owned
       handle is in a FIFO or a stage, completions of a queue go to
       consecutive ring slots, a response frees a handle of the queue of the
       oldest open write, and CPL_TAIL covers exactly the slots answered OK
     - abc bmc3, depth 12

The scheduler proof is bounded because its progress rule counts to 16 and its
deficits are 24-bit sums, and PDR did not close the ownership rules alone
within 15 minutes. A head can first be seen in cycle 2 after reset, and a
pop needs a registered view, a decision and a fire, so the first pop comes in
cycle 4 and a violation of the progress rule needs at least 18 cycles. The
depth of 23 catches every stall of 16 counted cycles that starts within five
cycles of the first head, which covers the first jobs of both queues. Stalls that need many refills first, and the deficit floor, which
23 cycles cannot reach, are covered by the sch_mixed simulations with the
same assertions in ``tf_sch_chk``. The harness keeps the weights to 1 or 3,
the quantum to 64 or 256 and end reports below 2^17 cycles, which keeps the
refill compares small enough for the solver. Job handles are unique in the
harness because a queue's entry counter does not wrap within 23 cycles.

The completion writer proof is bounded too. Its rules compare counts kept by
the harness with the writer's own pointers and FIFO counts, and the solver
slows sharply past 12 cycles, so the depth is 12. In 12 cycles from reset up
to four writes are open at once, in both queues, and rings of up to four
slots wrap. A full outstanding FIFO of eight writes and the wrap of an
eight-slot ring are not reached, and are left to the completion ring tests
(top_cpl_ring_full) with the same rules in ``tf_qm_cpl_chk``.

A failed assertion from ``abc pdr`` comes without a trace. To see one, run
the harness with ``mode bmc`` and the ``smtbmc`` engine, which writes a VCD
under ``build/formal/<proof>``.

Mutants
-------

``tools/mutants/mutants.tsv`` holds deliberate test bugs, each a one-line
change to an RTL file with the test that should catch it. ``make mutants``
runs ``tools/mutants/run.py``, which applies one row at a time to a copy of
the tree under ``build/mutants`` and runs the row's test there. A row is
killed when its test fails on the copy. A row whose change can never be
observed is shown equivalent instead. Its test column reads ``eqy``, and
``tools/mutants/prove.py`` proves the mutated module equivalent to the
original with eqy, for every run that starts with a reset. A row that
survives is listed with its reason either in ``known_survivors.tsv``, as an
open gap, or in ``waivers.tsv``, which allows two.

The proof sees the module alone, so every input is free. Where the mutant is
hidden only by what a neighbour drives, the row brings a wrapper,
``proofs/<id>.v``, that constrains the port exactly as the neighbour does,
and the neighbour's checker asserts the same rule in every simulation that
contains both units. The row's ``proofs/<id>.eqy`` leaves the mutated
register and the signals that guard it unmatched, so they end up in one
partition and the solver sees how they relate.

.. list-table::
   :header-rows: 1

   * - row
     - module
     - what the wrapper relies on
     - assertion
   * - M008
     - tf_qm_fetch
     - tf_qm_cpl uses table_write_handle only as the write address of its
       job table, written with table_write_valid
     - ``a_table_reads_written`` in ``tf_qm_cpl_chk``
   * - M015
     - tf_rr_job
     - tf_dma returns a read beat only for an accepted request and looks at
       rr_rd_ready only with a beat
     - ``a_rd_requested`` in ``tf_dma_chk``
   * - M022
     - tf_eng_result (miter, below)
     - tf_eng writes no result before the first result_clear after reset
     - ``a_write_after_clear`` in ``tf_eng_result_chk``

A module that the row does not touch can be kept out of the proof as a black
box, named with its instance in the ``[blackbox]`` section of the row's
``.eqy`` file. eqy then proves the nets into the box equal in gold and gate
and gives both designs the same free outputs. This holds only for a module
whose registers are all reset, because such a module answers the same inputs
with the same outputs. prove.py ties the box's reset pin off in the proof,
since eqy would otherwise cut the unit's reset net at the box and start every
partition from an arbitrary state. The pin carries the wrapper's reset in
both designs. M015 keeps ``tf_qpp_check`` out this way, so that its 14 by 14
multiply need not be matched against itself. When the gate instead loads
``qpp_f1`` from the wrong field, the partition of ``qpp_f1`` fails, which
shows that the box's inputs are compared.

Both rows merge their partitions per net instead of per bit, which brings
tf_qm_fetch from 3,216 partitions down to 310 and tf_rr_job from 916 to 182.
``python3 tools/mutants/run.py M008 M015 --jobs 1 --timeout 1800`` proved
M008 in 279 s and M015 in 119 s, each with two eqy jobs, on 8 shared cores at
a load average of about 30. Timed alone, prove.py used about 90 s of CPU for
M008 and 40 s for M015.

On tf_eng_result, with its 256-bit beats in eight banks, eqy was still
splitting the design into its per-bit fragments after ten minutes, before
any merge could apply. Such a row brings ``proofs/<id>.miter`` instead of an
``.eqy`` file, and ``tools/mutants/miter.py`` proves a SymbiYosys miter of
the two designs:

* Every RAM wrapper instance is cut out of both designs. Its read data is a
  free input shared by gold and gate, and its inputs are asserted equal
  whenever the RAM uses them (an address with its enable, write data with
  its write enable), so the contents of the two RAMs cannot part.
* Every other register of gate is cut as eqy cuts a matched one. Its readers
  take gold's value, and its own value is asserted equal to gold's. While the
  assertions hold the cut changes nothing, and the flattened miter folds all
  the logic that the two designs share.
* The registers the row names as its own stay apart, and the row gives the
  guarded invariants that relate them. Every register starts equal to its
  twin except the row's own, which start free.

The miter is then proved by k-induction at depth 1 with Bitwuzla.

M022 drops the reset of ``result_base[5]`` in tf_eng_result. The base is
loaded by result_clear and is only used to place result writes of bank 5,
and tf_eng writes no result before the first result_clear after reset. The
miter assumes exactly that, by dropping every write out of reset before the
first clear, and ``a_write_after_clear`` in ``tf_eng_result_chk`` asserts it
in every simulation that contains the engine. Until the first clear the
base, the stage-1 position and the stage-2 write index, bit and forwarded
word of bank 5 may differ between the two designs, and the invariants say
when they agree.
The proof took 59 s of wall time (27 s of CPU) at a load average of about 27
on 8 cores (``python3 tools/mutants/run.py M022``, the row as ``make mutants``
runs it). Writes in reset are left free, because the checker is off in reset.
As a check that the miter is not vacuous, a mutant that loads a wrong base
for bank 5 at result_clear fails the same miter in a bounded run from reset
(the bank-5 RAM write differs three cycles in), and M022 without the contract
fails its induction.

Rows of the newer units
~~~~~~~~~~~~~~~~~~~~~~~

Rows are drawn by ``tools/mutants/draw.py``, which lists every line of a
unit's folder that an operator can change, shuffles the list with a fixed
seed and picks an operator per line at random. The rows of tf_dmp_job,
tf_dmp_arb, tf_end_merge and tf_qpp_check (M039 to M050) come from one draw
with seed 1 over each of ``rtl/dmp``, ``rtl/top`` and ``rtl/common``, made
against a copy of the table. For every file we took the first three rows in
draw order, and where all three were of one kind, the first row of the other
kind replaced the third (for tf_dmp_job, whose first three were datapath
rows). The end-merge rows carry the unit ``tf_top``, because run.py picks the
file list by unit and ``rtl/top`` has no list of its own.

Three of these rows needed a new check. M042 lets tf_dmp_arb drop its grant
while a group waits at a stalled demapper, so the demapper input changes
under a valid. The arbiter's checker now asserts that the input holds until
it is taken (``a_in_held`` in ``tf_dmp_arb_chk``). M046 resets the last
source served to 3, past the last source, so a report from source 0 that
waits alone after reset is never served. The end-merge testbench now starts
with one report from each source alone, each after a reset. M048 breaks the
first power of the QPP check's reduction in a way that shows only for K
above 8,192, so the QPP vectors now add every even f2 at K = 8,960 with a
random f1 coprime to K (4,480 pairs), each verdict taken from the model's
permutation.

The results below were measured by
``python3 tools/mutants/run.py --jobs 2 M039 ... M050`` on the shared machine
(load average about 30 on 8 cores). A row's time is its wall time,
including the copy, the lint and the test's own build.

.. list-table::
   :header-rows: 1

   * - row
     - file, line
     - operator, kind
     - test
     - result
     - time
   * - M039
     - tf_dmp_job.v, 224
     - invert_condition, datapath
     - dmp_job_basic
     - survives, open
     - 145 s
   * - M040
     - tf_dmp_job.v, 218
     - constant_off_by_one, datapath
     - dmp_job_basic
     - survives, open
     - 141 s
   * - M041
     - tf_dmp_job.v, 169
     - drop_reset_assignment, control
     - dmp_job_basic
     - survives, open
     - 129 s
   * - M042
     - tf_dmp_arb.v, 78
     - constant_off_by_one, datapath
     - dmp_job_basic
     - killed by ``a_in_held``
     - 134 s
   * - M043
     - tf_dmp_arb.v, 97
     - swap_mux_arms, control
     - dmp_job_basic
     - killed, a load group came back wrong
     - 145 s
   * - M044
     - tf_dmp_arb.v, 71
     - drop_reset_assignment, control
     - eqy
     - proved equivalent
     - 61 s
   * - M045
     - tf_end_merge.v, 45
     - constant_off_by_one, datapath
     - end_merge_random
     - killed by ``a_valid_when_waiting``
     - 83 s
   * - M046
     - tf_end_merge.v, 64
     - constant_off_by_one, control
     - end_merge_random
     - killed by ``a_valid_when_waiting``
     - 85 s
   * - M047
     - tf_end_merge.v, 44
     - constant_off_by_one, datapath
     - end_merge_random
     - survives, open
     - 81 s
   * - M048
     - tf_qpp_check.v, 86
     - constant_off_by_one, datapath
     - tf_qpp_check
     - killed, 66 verdicts wrong
     - 139 s
   * - M049
     - tf_qpp_check.v, 91
     - constant_off_by_one, datapath
     - tf_qpp_check
     - killed, 23 verdicts wrong
     - 138 s
   * - M050
     - tf_qpp_check.v, 57
     - invert_condition, control
     - tf_qpp_check
     - killed by the testbench's cycle limit
     - 112 s

The four open rows are listed with their reasons in
``tools/mutants/known_survivors.tsv``. M039, M040 and M041 look equivalent
(M040 only narrows a zero extension inside a subtraction), but tf_dmp_job has
no eqy proof yet. M047 changes the merged payload only while ``end_valid``
is low, which no reader looks at, but its proof did not hold, because eqy
cut ``end_valid`` free in the payload partitions. M044 is proved with a
proof file that keeps the grant flag and the owner together and puts the
wide pass-through buses in one partition, which brought its wall time
from 12 minutes to about one.

A row costs about the CPU time of its test's own build and run, because
run.py builds in a fresh copy. Measured with ``/usr/bin/time`` around
``python3 dv/run_tests.py NAME`` after removing the test's build folder,
that is 51 s for ``dmp_job_basic``, 25 s for ``end_merge_random`` and 52 s
for ``tf_qpp_check``, and the proof of M044 takes 22 s. In ``tf_qpp_check``
the model's verdicts of the 4,480 added pairs take about 15 s, at 3.4 ms per
pair at K = 8,960.

Gate-level check
----------------

``make gate UNIT=tf_map`` simulates the MAP unit's netlist in Icarus
Verilog, outside CI. It needs ``FLOW_HOME`` for the ASAP7 cell models (the
``*RVT*.v`` files and ``empty.v`` of ``platforms/asap7/verilog/stdcell``).
``NETLIST`` names the netlist. By default the target takes the final netlist
of ``make pnr UNIT=tf_map`` and, when there is none, the synthesized one of
that run or of ``make synth-unit``, with a note saying so.

The testbench is the map unit's own (``dv/units/map/tb_map.sv``), built with
``TF_GATE``, a mask of the units that come from the netlist. The default
mask is ``0x81``, so units 0 and 7, the two ends of the chain, are netlists
and the six between stay RTL. The netlist's top module is renamed
``tf_map_gate`` in a copy, and ``dv/gate/tf_gate_map_slot.v`` picks netlist
or RTL for each unit. ``dv/gate/tf_gate_macros.v`` models the register-file
macros with the macro's own port names. Their contents start at X, and a
cycle without a read, a read of the word being written, or an enable or
address with an X bit gives X read data. Nothing has an initial value, so
every flop, net and RAM word starts at X. The cells switch with zero delay,
and the netlist's outputs are delayed by 10 ps so that the testbench samples
them before they change, as it does with the RTL.

Each case replays one of the ``map_model`` cases with the same seed, three
decoder 1 half-iterations with random stalls and interposed decoder 2 passes
where the case has them, and compares every output with the model. The
testbench also checks that ``map_busy``, ``map_done``, ``map_read_valid`` and
``map_out_valid`` of every unit are 0 or 1 at every clock edge from the first
one after reset, the read step and segment whenever ``map_read_valid`` is
asserted, and the output fields whenever ``map_out_valid`` is asserted. It
counts unknown control and unknown data apart. A probe that forced the
busy flop of one RTL unit to X in mid-run made the check fail with 93
unknown control outputs. The cases are the ``map_model`` cases up to
K = 1,024 (``--max-k`` of ``dv/gate/run_gate.py``), because one netlist unit
costs about 0.1 s of CPU time a cycle.

The run below took the synthesized netlist of ``make pnr UNIT=tf_map``
(``1_2_yosys.v``, passed as ``NETLIST``), because the layout had not
finished, with the default mask ``0x81``.

.. list-table::
   :header-rows: 1

   * - Case (code, correction, K)
     - Stall, interposed passes
     - Steps compared
     - Cycles
     - Unknown control
     - Unknown data
     - Errors
     - Result
   * - LTE, best fit, 40
     - 20 %, yes
     - 120
     - 300
     - 0
     - 49
     - 76
     - fail
   * - CCSDS, constant, 48
     - 30 %, no
     - 144
     - 201
     - 0
     - 41
     - 75
     - fail
   * - LTE, max-log, 1,024
     - 10 %, yes
     - 3,072
     - 2,290
     - 0
     - 0
     - 0
     - pass

An unknown output is counted in every cycle it is seen, and again as a
mismatch when it is compared, so the two counts overlap. Every mismatch that
the logs show (5 and 8 lines) is a step whose extrinsic, LLR and hard
decision are all X. The testbench stops printing mismatches at 20 errors, so
the others were not seen. The K = 1,024 case took 31 minutes of wall time on
the shared machine.

The control outputs were never unknown in these runs. The unknown data comes
from X pessimism of the cell models. A short sub-block runs one segment, and
the slots of the other segment compute on metrics that were never
initialized, which does no harm in the RTL. While ``stall`` is high, the
flops of the ACS and LLR pipelines must hold, but the synthesized hold logic
combines each flop's own output with the X data of the idle slot, and the
cell models cannot see that the X cancels. In the K = 40 case the first flop
that turns X during a stall is bit 0 of ``distance_s1`` of state 5 in the
beta ACS, whose D input is ``OA22(Q, a, b, c)``. The max* distance feeds
only the best-fit and constant corrections, which would explain why the
max-log case passes, but that case also differs in K and stall rate, so
this was not shown. A diagnostic run of the K = 40 vectors with no stall, no
interposed passes and only unit 0 from the netlist passes (120 steps in 143
cycles).

``dv/gate/hold_sat.py`` checks the hold logic on the netlist with the Yosys
SAT solver and the cell functions of the ASAP7 libraries. For the alpha ACS,
the beta ACS and the LLR stage it proves that the D input of every flop with
a Q pin equals Q while ``enable`` is low, for every value of the other flops
and inputs, and it requires the same claim to fail with ``enable`` high. The
13 flops with an asynchronous reset and an inverted output in the LLR stage
are not included, and neither are the flops of tf_map's own logic. On the
synthesized netlist all 3,704 flops hold (512 in each ACS and 2,680 in the
LLR stage), and the claim fails with ``enable`` high in each module. In
silicon these flops therefore hold through a stall whatever the idle slot
carries.

The check stays failing and is listed in ``dv/known_failures.txt``. Driving
the idle segment's ACS and LLR inputs with known values should remove the X,
but that RTL change has not been made or tried.

What the check does not cover:

* The routed netlist (``6_final.v``) had not been written when the check was
  run. It has a clock tree, and with zero-delay cells a flop behind more
  buffer levels can sample the new value of a flop behind fewer. A netlist
  written with ``write_verilog`` from the layout run's ``4_cts.odb``, with
  its clock tree and the placement's repair buffers, gave the same figures
  as the table in all three cases, and it passed the K = 40 diagnostic run,
  so no such race showed there. The repair after global routing can still
  add cells, and the final netlist was not simulated.
* All eight units from the netlist. A run with ``0xff`` reached its
  15-minute time-out in the K = 40 case on the shared machine.
* The bound checker ``tf_map_chk`` looks at internal signals, so it cannot
  be bound to the netlist, and the Icarus build leaves it out for the RTL
  units as well. ``map_model`` in ``make test`` runs it on all eight RTL
  units.
* Timing. The cells have no delays and no SDF is read.
