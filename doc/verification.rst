Verification
============

The RTL is checked in three ways. Simulation tests run by ``make test``. Each
unit has a bound checker in ``dv/checkers``, whose concurrent assertions run
in all simulations that contain the unit. SymbiYosys proofs under
``dv/formal`` run by ``make formal``, which is part of ``make ci``.

A test is one line of a ``tests.list`` file under ``dv/``, with a name and a
shell command, and ``make test`` runs them all through ``dv/run_tests.py``. A
test passes when its command exits with 0, prints a line that starts with
``PASS`` and prints no line that starts with ``FAIL``, ``%Error`` or
``%Fatal``. Unit testbenches are placed in ``dv/units``, and the top-level
testbench in ``dv/tb``. The top level is one Verilator build of the whole
block, with the test chosen by plusarg. Expected values come from the NumPy
model in ``dv/model`` or, for control behaviour, from a prediction that the
testbench makes from the specification. Each simulation starts from random
register values, drawn from the seed of the test. A test that fails and
cannot be fixed at once stays in its list and is named in
``dv/known_failures.txt``, with its reason and a pattern of the failure that
it expects (README, Known issues).

Radix-4 units
-------------

The radix-4 MAP unit gives the same bits as two radix-2 steps (interface
specification, Radix-4 steps), so every expected value of the release-1.0
tests still holds and the whole suite checks the new engine bit for bit. The
model computes the radix-4 form itself, and ``model_radix4`` compares it with
the radix-2 recursions kept in ``dv/model/tests/radix2.py``, vector for vector,
for both codes, all corrections, rail inputs and odd window, segment and
sub-block lengths. These tests were added or widened for the two-step
datapath:

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``model_radix4``, ``model_spread``
     - the radix-4 form against the radix-2 one, and the largest candidate
       spread that searches find against the bound of the specification
   * - ``map_acs``
     - tf_map_acs against two radix-2 steps of the model, both directions,
       codes and corrections, with level-1 and level-2 differences of
       exactly 22 and 58, single steps and random stall
   * - ``map_model``, ``map_model_sweep``, ``map_model_odd``,
       ``map_model_stress``, ``map_corner_x1_x2``
     - tf_map on pair reads and two result lanes against the model, each
       step out once, the pairing rule of the specification, P = 23 in every pass,
       odd windows (K = 40, 520, 536, 1,032, 1,048, 8,920), rail inputs at
       the largest spread found, and distances of 22 and 58 at both tree
       levels of both recursions (``+cover_x1_x2`` fails a level that
       misses one)
   * - ``tf_ilv``
     - pair reads from the half-banks, QPP with even M at full rate, paced
       QPP with odd M, table mode, a permutation that sends all sixteen
       lanes of a cycle to one half-bank, and pair changes with
       ``+forbid_table_wait``
   * - ``tf_ilv_table_wait``
     - interleaved QPP half-iterations that start from 1 to 100 cycles after
       the natural start of a new pair, with every read and write checked
       and the table-wait stall of exactly ``ceil(M / 2) + 8`` cycles less
       that delay (K = 1,024, 1,032, 6,144 and 8,920)
   * - ``tf_eng_result``
     - two writes per bank and cycle against a bit-array model, with
       stability, CRC chunks and tf_out reads
   * - ``tf_eng_cycles``
     - engine cycles at K = 1,000, 1,032, 6,144, 8,920 and 8,960, with the
       paced cases
   * - ``top_decode_qpp_odd``, ``corner_half_bank_conflict``
     - QPP at K = 1,032 and 8,920 at the top, and a table that puts the
       sixteen targets of every pair cycle into one half-bank in both
       decoders
   * - ``top_throughput``, ``top_throughput_pair_change``,
       ``top_throughput_harq``, ``top_throughput_export``
     - the throughput target of 1,600 Mb/s, 1,600 Mb/s with LLR export on
       every job and 1,400 Mb/s with HARQ combining on every job, and the
       pair change of DR-R4-2 as a reported figure, each over 64 jobs (16 per
       engine) from the first doorbell to the last completion

The coverage figures of the next section were measured on the radix-4 RTL,
without the radix-4 cover points of the review rows, which were added after
that run.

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

The report (``dv/coverage_report.py``) merges the data of every passing test
with ``verilator_coverage --write``, writes ``coverage.info`` (lcov) and
annotated sources in ``build/coverage/annotated`` beside it, and prints one
row per unit of ``rtl/``, the totals and every cover point. A unit is a folder
of ``rtl/``, except that ``rtl/eng`` is split into the engine (``tf_eng*``),
the interleaver (``tf_ilv*``), the iteration control (``tf_itc*``) and the
MAP unit (``tf_map*`` and ``tf_maxstar``). The rows of the single files go to
``build/coverage/files.txt`` and the points missed, with their source line, to
``build/coverage/missed.txt``. Testbenches, checkers and the model are left
out of the figures.

Verilator's line coverage gives every statement block a point, and every
arm of an ``if`` with an ``else`` and every ``case`` item is such a block.
It counts as branches the two arms of an ``if`` without ``else`` (the empty
arm included) and the two sides of every ``?:``. Continuous assignments carry
no point, so a file of assignments and instances has none (tf_dma_intake, for
example). A point of a module with several instances is hit when any instance
hits it. The target is 90% of the line points and 90% of the branch points in
every unit, each on its own, and every cover point hit at least once.

The report fails when:

* a unit is below 90% of its lines or of its branches,
* a cover point or covergroup bin is never hit, or a ``cover property`` or
  ``covergroup`` of ``dv/checkers`` is missing from the data,
* a test of the list has no status from a ``COVERAGE=1`` run, failed, or
  passed without writing a data file (a known failure is listed and its data
  is left out),
* a test that runs no simulation (the model's self-tests, the SymbiYosys proof
  and the AXI checker's self-test) writes data,
* a ``coverage.dat`` appears in the repository root, which happens when a
  simulation runs without its data file name,
* ``verilator_coverage`` fails, a data line cannot be parsed, or a point has a
  type other than line, branch, user or covergroup,
* an exclusion names a line that no longer reads as written, or excludes
  nothing.

A single test can be run with ``python3 dv/run_tests.py --coverage NAME``.
Its data replaces that test's folder only, so the report then combines it
with the last full run and says which tests have no data.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are the ``cover property`` statements and
the covergroups of the bound checkers in ``dv/checkers``. ``--coverage-user``
turns each cover statement into one point and each covergroup bin, crosses
included, into one point of the data file. The report reads them from there,
because ``get_coverage()`` returns 0 under Verilator. A point is summed over
all instances of its checker and over all tests, so a point of a unit can be
hit by the unit's own testbench as well as by a top-level test.

.. list-table::
   :header-rows: 1

   * - point
     - checker
     - hit when
     - hit by
   * - ``c_all_lanes_one_bank``
     - tf_ilv_net
     - all eight lanes of the table write network push into one bank in the
       same cycle
     - ``corner_bank_conflict``
   * - ``c_queue_reset_mid_iteration``
     - tf_eng
     - the queue of the running job enters its reset while the MAP units run
       a half-iteration
     - ``top_decode_abort``, ``corner_queue_reset_mid``
   * - ``c_crc_pass_first_half``
     - tf_itc
     - the CRC verdict of half-iteration 1 passes and ends the job
     - ``corner_crc_first``, ``top_decode_limits``
   * - two unnamed points in tf_maxstar_chk
     - tf_maxstar
     - ``|a - b|`` of a best-fit max* is exactly x1 (22) or x2 (58)
     - ``map_corner_x1_x2`` and most decode tests
   * - ``c_harq_saturation``
     - tf_rr_fill
     - a HARQ combine adds an old and a new value whose sum lies beyond
       +/-127
     - ``corner_harq_saturation`` and four other decode tests
   * - ``c_window_limit_crossed``
     - tf_dma
     - a request of a window-region client starts inside its queue's window
       and ends past the limit
     - ``corner_window_edge``
   * - ``modulation_correction_cg``
     - tf_dmp
     - a symbol group of each of the five modulations under each of the
       three correction modes (15 cross bins)
     - ``dmp_directed``
   * - ``decode_mode_cg``
     - tf_top
     - a decode result (OK or CRC_FAIL) of each code with each interleaver
       mode and each HARQ mode (12 cross bins)
     - ``top_decode_modes`` (every bin), others in part
   * - ``c_latency_preemption``
     - tf_sch
     - a latency-class job cancels a preloaded slot
     - ``dr_harq_preempt``
   * - ``c_queue_reset_in_fetch``
     - tf_qm
     - a queue enters its reset while a descriptor read of it is in flight
     - ``top_queue_reset_fetch``, ``top_queue_reset_fetch_s3``
   * - ``c_queue_reset_in_load``
     - tf_rr_job
     - the queue of the job being loaded enters its reset
     - ``top_decode_abort``
   * - ``c_queue_reset_in_decode``
     - tf_eng
     - the queue of the running job enters its reset
     - ``top_decode_abort``, ``corner_queue_reset_mid``
   * - ``c_queue_reset_in_write_back``
     - tf_out
     - the queue of the job being written out enters its reset
     - ``top_decode_abort``
   * - ``c_table_wait``
     - tf_ilv
     - the MAP units wait for the QPP position table
     - ``tf_ilv_table_wait``
   * - ``c_enable_at_drain_end``
     - tf_qm_drain_chk (tf_top ports)
     - a QCTRL enable write is applied in the cycle that the drain of the
       queue finishes
     - ``top_enable_at_drain_end``
   * - ``c_enable_write_at_drain_finish``
     - tf_qm_queue
     - the same cycle, seen at the queue's own drain and enable signals
     - ``top_enable_at_drain_end``
   * - ``status_cg``
     - tf_qm_cpl
     - a completion record of each of the eight statuses is sent to the
       ring, refused descriptors and aborts included
     - BAD_DESCRIPTOR by ``top_queue_reset_fetch``, TABLE by
       ``top_decode_bad_table``, BUS by ``top_decode_bus_error``, WINDOW
       and HARQ by ``corner_window_edge``, CRC_FAIL and ABORTED by
       ``top_decode_abort``

   * - ``c_paced_two_entries``
     - tf_ilv
     - a FIFO of the write network takes two entries in one cycle of a paced
       QPP half-iteration (odd M, DR-R4-1)
     - ``tf_ilv``
   * - ``c_paced_interleaved_read``
     - tf_ilv
     - the second step of a pair is read in the stalled cycle of a paced
       interleaved QPP half-iteration (DR-R4-1)
     - ``tf_ilv``
   * - ``c_pair_change_no_wait``
     - tf_ilv
     - the first table read of an interleaved half-iteration whose job
       changed (K, f1, f2) from the engine's previous QPP job, with no
       table-wait stall since the job's first half-iteration started
       (DR-R4-2)
     - ``tf_ilv``
   * - ``c_soft_close_transfer_held``
     - tf_qm
     - during a soft reset the AXI4-Lite slave is closed while it still holds
       a transfer, so the unit reset waits (DR-R4-6)
     - ``corner_soft_reset_status``, ``corner_soft_reset_decode``
   * - ``c_soft_close_request_waits``
     - tf_qm
     - during a soft reset a new AXI4-Lite request waits at the closed slave
       before the unit reset (DR-R4-6)
     - ``corner_soft_reset_status``
   * - ``c_export_release_before_writes``
     - tf_out
     - a write beat is taken while the job of an engine that tf_out released
       after its export reads is still open (DR-R4-7)
     - ``out_perf``
   * - ``c_release_wait``
     - tf_out
     - an engine waits for tf_out to release its result buffer (DR-R4-7)
     - ``out_perf``
   * - ``c_harq_output_from_fill_lap``
     - tf_rr_fill
     - a HARQ output beat leaves a circular-buffer fill pass that streams the
       output, with no lap of its own (DR-R4-8)
     - ``rr_ci_seed1``
   * - ``c_stream0_window_32_rows``
     - tf_rr_window
     - a fill window of stream 0 with all four words and all 32 lanes is
       taken (DR-R4-8)
     - ``rr_ci_seed1``
   * - ``c_export_both_halves``
     - tf_eng
     - tf_out holds the engine's result and reads an LLR pair with both
       half-banks of every bank of the held copy enabled for a read in that
       cycle, and moves on to the next pair (DR-R4-7)
     - ``tf_eng_short``

The nine points of the review rows (``c_paced_two_entries`` to
``c_stream0_window_32_rows``) are in the run below and are hit there.
DR-R4-3, DR-R4-4, DR-R4-5 and DR-R4-9 are timing, area, throughput and
CI-time figures with tests of their own, so they have no cover point. The
read port of tf_eng_result carries both half-banks under one address, so
``c_export_both_halves`` looks at the enables of the single-port LLR RAMs
themselves, one per half-bank and copy, which the bind of tf_eng_chk
reaches by name. It was added after the run below.

``corner_queue_reset_mid`` waits until the scheduler monitor shows the job
of queue 0 starting in an engine and writes the queue reset 420 cycles later,
near the middle of the 855-cycle first half-iteration of its K = 6,144 job.
A job can wait in the preload slot of a busy engine for thousands of cycles
after its input has been read, so a reset timed from the doorbell lands
there more often than in the decode. With ``+cover_queue_reset_mid``
tf_eng_chk counts the hits of ``c_queue_reset_in_decode`` and
``c_queue_reset_mid_iteration`` and fails the test when either is 0.

The reset sweeps (``corner_queue_reset_load`` and its two variants with
queue 1 behind, and ``corner_demap_reset``) time the QCTRL reset from the
cycle that takes the last beat of the queue's first descriptor. The testbench
sees that beat and offers the write in the falling edge before their cycles,
so the idle slave takes the write exactly the chosen number of cycles later,
and the test checks that it did. Every round starts from ``rst_n``, so a
reset that never ends costs one round and not the sweep. A round fails when
reset busy has not cleared 500 cycles after the write, when the queue shows a
read or write request on the bus more than 16 cycles after it (the
specification says only "a few cycles"), when a job of the queue ends other
than ABORTED or twice, and when queue 1's jobs differ from the model. The
load sweep without queue 1 takes every delay from 0 to 30 cycles, and the two
with queue 1 behind take the odd ones, to keep each run short.

``top_enable_at_drain_end`` drains queue 0 while a K = 6,144 job decodes,
with memory answering after exactly 30 cycles. A first drain measures when
the drain ends, and seven more write QCTRL enable at -3 to +3 cycles from
that end. After each attempt the host checks QCTRL, drain done and
IRQ_STATUS bit 2 (set only when the enable did not come before the end), and
every job is compared with the model. ``c_enable_at_drain_end`` is the
port-level view of the corner. It is bound to tf_top and infers the cycle
from the register write timing and the one-cycle ``irq`` delay of
doc/interface.rst, and ``+cover_enable_at_drain_end`` fails the test when it
never fires. ``c_enable_write_at_drain_finish`` in tf_qm_queue_chk sees the
same cycle inside the queue, where ``a_enable_write_applied`` checks that the
enable is kept.

``top_decode_modes`` posts one job for each of the twelve combinations of
code, interleaver mode and HARQ mode on two queues. Each HARQ combine job
reads random soft values that the test preloads into the queue's partition. ``top_queue_reset_fetch``
answers reads after 100 cycles and writes the queue reset a few cycles after
the descriptor read of the queue has left, in six rounds on six queues. The
host model then checks that every descriptor fetched before the reset
completes (ABORTED allowed), that none behind DESC_HEAD does, and that the
queue completes new descriptors after its enable.

Exclusions
~~~~~~~~~~

A point that no test can reach is excluded in ``dv/coverage_exclusions.tsv``,
one row per point or group with the file, the line, the arm (``*`` for every
point of the line), a piece of the line's text, and the reason. The reason
says why the point is unreachable, for example a state encoding that is never
assigned. A point that is only hard to reach is never excluded. The report
checks that the line still contains the text, so an exclusion goes stale
loudly when the RTL moves.

Result
~~~~~~

The figures below come from one ``make coverage TEST_JOBS=4
TB_BUILD_JOBS=4`` over the whole test list of the release RTL, with the
exclusions applied, on a machine of 8 cores that ``bash .ci/run`` shared for
most of the run. It took 38 min 10 s of wall time and 7,652 CPU seconds
(user and system, ``/usr/bin/time``), of which the tests used 7,640. ``tf_ilv_table_wait`` and
``tf_ilv_table_wait_first`` joined the test list after that run started, on
the same RTL and checkers, so they were then run with ``python3
dv/run_tests.py --coverage`` into the same data folder (87 CPU seconds), and
``make coverage-report`` was run on the whole data.

156 tests passed and none failed. ``dr_table_early`` and
``tf_ilv_table_wait_first`` failed as listed in ``dv/known_failures.txt``,
so their data is left out. The report passed: every unit is above 90% of its
lines and of its branches, and all 90 cover points and bins are hit, the
nine points of the radix-4 review rows among them. ``c_table_wait`` is hit
only by ``tf_ilv_table_wait``, where the testbench starts the interleaved
half-iteration before the table is built, because the engine's own natural
half-iteration always outlasts the table build. The 18 line and branch points
still missed are listed in ``build/coverage/missed.txt``.

An earlier run of the same list with ``TEST_JOBS=3``, on a machine that a
whole-design synthesis and other builds shared, took 1 h 56 min and gave the
same unit figures, before the nine points of the review rows and the two
table-wait tests were added. ``c_table_wait`` was its only missed point.

.. list-table::
   :header-rows: 1

   * - unit
     - line points hit
     - lines
     - branch points hit
     - branches
     - points excluded
   * - common
     - 29 of 29
     - 100%
     - 32 of 33
     - 97.0%
     - 2
   * - dma
     - 34 of 34
     - 100%
     - 114 of 114
     - 100%
     - 0
   * - dmp
     - 93 of 93
     - 100%
     - 156 of 156
     - 100%
     - 0
   * - enc
     - 118 of 118
     - 100%
     - 259 of 262
     - 98.9%
     - 2
   * - eng
     - 49 of 49
     - 100%
     - 162 of 162
     - 100%
     - 1
   * - ilv
     - 92 of 92
     - 100%
     - 197 of 198
     - 99.5%
     - 1
   * - include
     - 57 of 57
     - 100%
     - 12 of 12
     - 100%
     - 16
   * - itc
     - 21 of 22
     - 95.5%
     - 49 of 52
     - 94.2%
     - 0
   * - map
     - 68 of 68
     - 100%
     - 226 of 226
     - 100%
     - 7
   * - out
     - 35 of 35
     - 100%
     - 152 of 152
     - 100%
     - 0
   * - qm
     - 162 of 162
     - 100%
     - 186 of 190
     - 97.9%
     - 0
   * - rr
     - 184 of 186
     - 98.9%
     - 326 of 328
     - 99.4%
     - 0
   * - sch
     - 68 of 68
     - 100%
     - 115 of 116
     - 99.1%
     - 0
   * - top
     - 7 of 7
     - 100%
     - 18 of 18
     - 100%
     - 0
   * - total
     - 1,017 of 1,020
     - 99.7%
     - 2,004 of 2,019
     - 99.3%
     - 29

The exclusion of the default arm of the table loader's state machine was
moved to its line after the comment pass before the report was made. The
reason given in the row was not checked again against the RTL.

The last run on the radix-2 MAP units of release 1.0 took 32 min 33 s with
``TEST_JOBS=4`` on 8 cores, passed 128 tests and hit all of its 64 cover
points.

Coverage is not part of ``make ci``, because the run takes longer than the
half hour that CI aims at.

Register limits
---------------

A queue iteration cap of 0 acts as 1, and a CRC length above 24 acts as 24.
The random tests do not draw these values, and two tests aim at them. Both
check the status, the half-iteration count, the hard decisions and the LLRs
against the model bit-exact, and the engine testbench also checks each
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

The jobs were chosen by also running the model with four wrong readings of
the rules: a cap of 0 read as 2 or as 15, and a length above 24 taken
literally or as 0. Each of them changes the status or the half-iteration
count of at least one job of each test. The model applies the rules in
``QueueSettings.from_registers``, ``effective_cap`` and ``decode``, and
``model_job`` checks them through ``jobs.run``.

``python3 dv/run_tests.py --coverage tf_eng tf_eng_limits`` gives the data of
both engine tests. Merged, they hit 41 of the 42 points of tf_eng_seq.v
against 39 for tf_eng alone. The two points that only tf_eng_limits hits are
conditional branches at lines 71 and 74, and the one left is the excluded
unused-state arm. Over the whole test list (``make coverage``, with
``top_decode_limits``) both sides of the CRC length clamp at line 82 of
tf_itc.v are hit as well.

CRC polynomial above the length
-------------------------------

The CRC uses the L low coefficients of the polynomial of the queue, with x^L
implied. CRC_POLY keeps bits 23:0 as written and CRC_LENGTH bits 4:0, and the
field can therefore hold coefficients at and above L, which must have no
effect. A register that kept them would differ from the specified one only
after a last bit whose feedback is 1. For a word that passes the specified
check, that happens only when the L low coefficients are all zero. Then
G(x) = x^L, all words of L bits or more pass, and a word that ends in 1 tells
the two readings apart. The tests therefore use such polynomials as well as
ordinary ones with bits above L.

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
testbench also checks each extrinsic. The jobs were also run through the
model with the polynomial field unmasked. Each job with zero low
coefficients then changes its status or its half-iteration count, and the
other jobs keep theirs.

Watchdogs of the top-level tests
--------------------------------

Every top-level test ends by its cycle watchdog (``+max_cycles``) with a
FAIL line, and the waits inside a test that can hang give up earlier with an
ERROR that names what they waited for. Each AXI4-Lite handshake of
``tf_axil_master`` gives up after 20,000 cycles. A test's watchdog is twice
the cycles of its passing run with seed 1 plus 5,000, rounded up to a
multiple of 10,000, unless its row in ``dv/tb/tests.list`` gives a figure of
its own (the fairness, heavy-load, reset-sweep and many-lap tests). The
cycles are those printed on the PASS line of each test in one `make test`
of this tree.

Soft reset and STATUS
---------------------

The busy flag, the soft reset sequencer and the AXI4-Lite slave run on
``rst_n`` alone, so no STATUS read may see the unit reset (interface
specification, Drain, queue reset and soft reset). The testbench watches
``top_unit_rst_n`` inside tf_top to find the cycles of assertion and release,
drives nothing through it, and checks every answer at the ports. A STATUS
read returns busy = 1 when its AR handshake comes after the cycle in which the
CTRL write is taken and before the release, and 0 when it comes in the first
cycle in which ``top_unit_rst_n`` is high again or later. The rule of the
specification starts at the B handshake of the CTRL write. We start one
cycle after the write is taken, because the register rule of the
specification makes a read see a write applied before its sampling cycle.
No AR, AW or W handshake may fall in a cycle in which the unit reset is low.

The assertion cycle depends on when the queues go idle, and a read that the
slave has taken delays it, so the test does not aim single reads at it.
Instead it offers STATUS reads as a stream (``read_stream`` in
``tf_axil_master``). The stream starts in the cycle in which the CTRL write
is offered, or one or two cycles later, and offers each AR in the cycle after
the AR handshake of the one before, so ARVALID stays high while a response is
pending and while the slave holds a read. It stops once a read returns
busy = 0 after the release. A cycle from two before to two after the
assertion counts as covered when ARVALID of a STATUS read is high in it,
whether the slave takes the read in that cycle or holds it, and each answer
is checked by the cycle of its AR handshake. The test fails unless all five
cycles are covered on the idle block and on the decoding block.

Single reads are then offered in each of the first three cycles of the unit
reset and in the first cycle after the release, one soft reset each, and a
round that misses its cycle is repeated up to three times.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``corner_soft_reset_status``
     - on an idle block, and on one with K = 6,144 jobs posted on five queues
       and two of them loaded: three soft resets with a read stream (start
       lag 0, 1 and 2 cycles), then one soft reset per single read. After each
       reset, DRR_QUANTUM is written in the first cycle after busy reads 0,
       must get OKAY and is read back. The reset values and two decode jobs
       are checked at the end

With seed 1 the test passes in 22,398 cycles and 14.6 to 15.6 CPU seconds
in three runs (``make test TESTS=corner_soft_reset_status``), and seeds 2 and
3 pass as well (``dv/tb/run_jobs.sh corner_soft_reset_status SEED
reset_traffic``). In every stream round the slave takes a read five cycles
before the assertion and answers it in the cycle before the assertion. It
holds the read offered next, from four cycles before the assertion until two
cycles after the release, and answers it with busy = 0. The cycles two and
one before the assertion are therefore covered by held reads only, and no AR
handshake falls in them on this RTL. No AXI4-Lite transfer was taken while
the unit reset was low.

On this RTL the slave takes no read from four cycles before the assertion to
the cycle after the release, so the ports cannot show in which of those
cycles busy falls. A busy rule that ends one cycle after the release gives
the same verdicts, and the test cannot tell the two apart.

Deliberate test bugs on a copy of the testbench show that the checks can
fail (seed 1). The test fails when busy is expected from the cycle in which
the CTRL write is taken, or only from two cycles after it, because stream
reads have their AR handshake in those cycles on both blocks. It also fails
when the stream offers each read only after the answer to the one before,
because ARVALID is then low two and one cycles before the assertion on both
blocks. It passes with the busy rule ending one cycle after the release, as
above.

Scheduler monitor
-----------------

The top-level testbench binds a monitor, ``tf_tb_sch_mon``
(``dv/tb/tf_tb_sch_mon.sv``), to the ports of tf_sch and looks at nothing
inside it. The monitor logs these events:

* each engine dispatch (``sch_job_valid`` with ``sch_job_slot`` and the job
  word), with the first cycle of ``eng_slot_started`` of its slot and the
  cycle in which the slot's busy flag falls,
* each cancel that an engine takes (``sch_cancel_valid`` with
  ``eng_cancel_ready``),
* each job handed back to tf_qm (``sch_return_valid`` with
  ``sch_return_ready``),
* the cycle in which tf_rr is ready for the next load command after each
  fill (``cmd_ready`` low and then high without ``cmd_cancel``).

It tracks the job in each slot and the job that started last on each engine,
and a cancel is charged to the job that was running on its engine when the
cancel was taken. It also counts the jobs in flight of each queue from the
pops, returns and end reports, and checks these rules in every top-level
test, each broken rule being a test error with its cycle:

* a cancel empties a slot that holds a dispatched job that has not started
  and is not latency class, and an engine takes at most one cancel between
  two starts,
* the jobs returned to tf_qm are the cancelled ones, in order and with their
  job words unchanged,
* every popped job is delivered before the next pop, with the word it had at
  the head of its queue, and decode, encode and demap jobs reach only the
  engines, the encoder and the demap job unit,
* a dispatch goes to a slot that is not busy, not given a job in the last
  four cycles that has not yet shown busy, and not emptied by a cancel that
  tf_rr has not taken, and an encode or demap job goes to an idle unit,
* a job is popped only while it is not in flight, and only while its queue
  has fewer jobs in flight than its cap (the largest acting cap of the last
  four cycles), and every end report and return belongs to a job in flight,
* while a latency-class queue waits, at most one round-robin queue is
  popped. The wait begins once the queue has shown for eight cycles a valid
  and unchanged head, room under its cap, no pop or return of its own and a
  free resource for its job. The one pop must be the decision pending when
  the wait began, which fires in the first cycle in which nothing holds it
  back. In every cycle from the one before the wait began up to the pop, the
  output register of tf_sch must therefore be busy (a command offered to
  tf_rr or a unit, or a job popped and not yet offered), or a returned job
  of the popped queue must be offered to tf_qm,
* a waiting latency-class queue is popped within 16 cycles in which no
  command waits for tf_rr or a unit.

The eight cycles cover the registered view of the heads, the three held
cycles after a pop or return and the decision register. doc/scheduler.rst
lets the decision pending when a latency queue began to wait overtake it,
and that decision stays pending while tf_rr fills the job before it, which
can take hundreds of cycles. In ``top_decode_wide_random_stall``, for
example, latency-class queue 2 is popped at cycle 5,768 and held, tf_sch
offers a command from cycle 5,769 that tf_rr takes at cycle 6,228, and
round-robin queue 1 is popped at cycle 6,229 while queue 2 waits with its
next head. The ports do not show the cycle of a decision, so a round-robin
decision taken after the wait began, while the output register is busy,
passes as the pending one. There is still at most one per wait. With
``+sch_trace_from=N`` (and ``+sch_trace_to=N``, 200 cycles later by
default) the monitor prints one line per cycle with the heads, pops,
slots, commands and returns that it sees.

The progress of round-robin queues depends on their deficits,
which the ports do not show, and is asserted inside tf_sch by ``a_progress``
of tf_sch_chk.
``dr_latency_pair`` and ``dr_harq_preempt`` also read the log at the end. The
second applies the rules below, except the two on the totals, and checks that
the HARQ job is preempted once.

``dr_latency_pair`` (DR-11, seeds 1 and 2 as ``dr_latency_pair`` and
``dr_latency_pair_s2``) posts one latency-class K = 1,024 job on each of
queues 0 and 1, in two rounds, while queues 2 to 7 keep every slot filled
with K = 6,144 jobs. From the log it checks these rules:

* a cancel empties a dispatched job that has not started and is not latency
  class, on an engine where another job has started,
* no running job sees more than one cancel on its engine,
* the jobs returned to tf_qm are the cancelled ones, in order and with their
  job words unchanged,
* a job is dispatched once, plus once for each time it was preempted, with
  the same job word each time,
* at least one preemption happens, so that the rule is exercised,
* there are no more preemptions than latency jobs.

The reloads on the AXI bus give a second view. Latency jobs are read once,
and a queue has no more reloads than preemptions of its jobs (fewer when a
job is cancelled before its load begins). The test also checks that both
latency jobs of a round complete and that the first does so within 16,000
cycles of its doorbell.

A cancel that lands after the running job has already left its slot is
still charged to that job, because the scheduler decided it while the job
ran. The test prints how many cancels did so. The number of preemptions of
one displaced job is printed but not bounded, because a returned job may be
preempted again during a later running job, which the specification allows.

Tenants that fail, weigh 0 or hold the load path
------------------------------------------------

These tests put one queue that takes more than its jobs show beside ordinary
queues. The share of a queue is taken from what it holds, not from its
completion records, because a job that fails reports 0 cycles however long it
ran.

The failing-tenant tests count the occupied engine cycles of each queue as
doc/scheduler.rst defines them, from the logs of ``tf_tb_sch_mon`` and
``tf_tb_out_mon``. An end at tf_out is matched to its dispatch by tag and
engine, so aborted jobs may end in any order, and a job without an end there
counts until its slot empties. Each cycle of an engine goes to the oldest job
it holds. The counts are held to the lag bound of doc/scheduler.rst twice,
from the first cycle and over the span after the warm-up. Over a span that
starts later every lag can move across its whole range, so that bound is
``(1 - p) (F + Lq) + p`` times the sum of ``F + Li`` over the other queues, on
both sides. A queue that is reset over and over is not always backlogged and
misses refills, so only its lead over its share is bounded.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``top_failing_tenant_window``
     - queue 0 (SCHED 0x801) and queue 1 (SCHED 0x808), DECODE 0x1026, both
       backlogged with K = 512 natural-order jobs without early termination,
       so each job decodes 12 half-iterations. Queue 0's hard decisions start
       at its window limit, so its jobs decode in full and end WINDOW at the
       first output write. The occupied engine cycles of both queues up to
       cycle 50,000, and from cycle 5,000 to 50,000, must each be within the
       lag bound
   * - ``top_failing_tenant_reset``
     - the same queues with queue 0's outputs in its window. Queue 0 posts ten
       jobs, and at the first output write of one of them, after its decode,
       the queue is reset and enabled again, over and over. Queue 0's lead
       must stay below its bound over both spans
   * - ``top_drr_weight_zero``
     - queue 0 with SCHED 0x800 and queue 1 with SCHED 0x801, DECODE 0x1021,
       two K = 40 jobs each. Every job completes and SCHED reads back as
       written, within a watchdog of 10,000 cycles
   * - ``top_drr_quantum_zero``
     - SCHED 0x801 and 0x808 with DRR_QUANTUM written 0, which reads back 0,
       and the same jobs
   * - ``top_heavy_load``
     - queue 0 (weight 1) posts K = 40 jobs with E = 2^20 - 1 from a circular
       buffer beside queues 1 to 7 of weights 1, 2, 2, 4, 4, 8 and 8 with jobs
       of K = 256 to 1,024. Once the other queues have completed 200 jobs,
       which must happen within 200,000 cycles, every queue must be within
       its lag bound, with the service of queue 0 counted as the cycles from
       the take of each of its load commands until tf_rr is ready again, and
       each queue's own M, J and u. Queue 0 is charged its load-path estimate
       and may hold the load path the clamp longer than it pays for, because
       its correction compares the charge with engine cycles

Random decode jobs
------------------

``top_decode_random`` and its seed variants draw jobs of K up to 2,048 on four
queues, with the QPP pair that the model finds for K, circular-buffer or
natural-order input and CRC lengths of 8, 16 and 24. The ``wide_random``
profile of ``gen_jobs.py`` draws from the whole descriptor and queue register
range instead, and every job is compared with the model as in the other
decode tests.

.. list-table::
   :header-rows: 1

   * - item
     - draw
   * - queues
     - all eight, a quarter of them in the latency class, weights of 1, 2, 8,
       64 and 255 and in-flight caps from 0 to 8
   * - DECODE
     - iteration caps of 0 to 6, 8, 10 and 15, all four correction codes, and
       scales from 8 to 24, with 0 or 31 on one queue in ten
   * - CRC
     - lengths from 0 to 31 with the default or a random polynomial, and a
       random initial value on half of the queues with a CRC
   * - K
     - 40 and 8,960 on about 8 % of jobs each, K / 8 odd from 6,152 to 8,952
       on 10 %, and the rest from 40 to 8,960, most of them up to 1,024
   * - interleaver
     - QPP with a random pair on 40 % of jobs and f2 = 0 on 10 % (the
       identity on half of those), else the model's pair. Table mode on about
       30 %, with the reuse flag drawn, two in five tables taken again from an
       earlier job of the queue with the same K where there is one, and f1 and
       f2 set to any value on one in five. A pair or a table that is not a
       permutation on 3 % each
   * - input
     - circular buffer (55 %), natural order (30 %, some with E and k0 set,
       which the block ignores) and I/Q symbols of every modulation (15 %,
       some with k0 of Ncb or more or with E = 0)
   * - rate
     - E from 1 to 16, near K, at the non-null count and one either side, up
       to 8 Ncb, and 2^20 - 1
   * - other
     - a filler count below K - L on a quarter of the jobs, k0 of 0 and
       Ncb - 1, every HARQ mode with or without export, descriptor caps of 0
       to 4, 6, 8 and 15, every early-termination mode, a HARQ store and a
       combine of the same word in order (5 % of draws), and CRC-terminated
       jobs whose SNR is raised until the CRC of the model first passes after
       the second half-iteration (10 %)

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``top_decode_wide_random``
     - 20 jobs of ``wide_random`` (seed 1) under the memory of
       ``top_decode_random``
   * - ``top_decode_wide_random_stall``
     - 20 jobs of ``wide_random`` (seed 2), run under the test name
       ``decode_export_random`` to take its memory, whose reads and write
       responses take 1 to 120 cycles and whose AW, W and B stall half of the
       cycles

The profile draws decode jobs only, so encode and demap jobs do not share the
queues with them here.

Repetition over many laps
-------------------------

A format 0 job whose E covers the circular buffer many times adds to each
position once a lap, and the sum saturates at +127 and -127 after every add. The
``laps`` profile of ``gen_jobs.py`` posts such jobs so that the order of these
adds can be seen at the top level. Queue 0 has a 24-bit CRC, and queue 1 a
random column permutation and the filler counts given with ``--fillers``.
E is a whole number of laps of the N non-null positions plus 0, 1, N - 1 or a
random count. k0 takes in turn the starts R (24 rv + 2) of the four
redundancy versions, 0, Ncb - 1 and two random positions. The kind of input
and the HARQ mode go in turn, so nine jobs cover every pair, and a combining
job reads a HARQ input made mostly of +127, -128, +126 and -127.

.. list-table:: Kinds of input
   :header-rows: 1

   * - kind
     - values
   * - walk
     - random values, 40 % of them +127 or -128, so most positions hit a rail
       and leave it again many times
   * - switch
     - large values against the coded bit up to a lap drawn for each
       position, then small ones towards it. Only adds that saturate lap by
       lap bring the sum back across zero, and the job decodes.
   * - channel
     - BPSK LLRs at 2 to 9 dB for the rate K / E, with up to seven -128
       values

Every job is compared with the model as in the other decode tests (status,
half-iterations, hard decisions, LLR export or its untouched area, and the
HARQ output bytes).

.. list-table::
   :header-rows: 1

   * - test
     - jobs
     - cycles
   * - ``top_rr_laps_small``
     - nine at K = 40, 48 and 104 with 20 to 40 laps
     - 20,570
   * - ``top_rr_laps_deep``
     - two combining jobs (walk at K = 40, switch at K = 104) of 150 to 200
       laps
     - 24,072
   * - ``top_rr_laps_k512``
     - six at K = 512 with 20 to 40 laps
     - 20,517
   * - ``top_rr_laps_n16k``
     - two combining jobs of 16 laps at N = 16,380 (K = 5,456, walk) and
       N = 16,384 (K = 5,464 with 10 filler bits, switch)
     - 27,652
   * - ``top_rr_long_e``
     - one combining switch job alone, K = 40, E = 2^20 - 1 (7,943 laps and
       99 values), k0 = 52 (rv 1)
     - 42,140

The cycles are those of the whole run with seed 1 (seed 2 for
``top_rr_laps_deep``). Each watchdog (``+max_cycles``) is about three times
the run, except that of ``top_rr_long_e``, which is 90,000 (about twice).
``top_rr_long_e`` prints its record and the span of load reads with
``+job_trace``. In the run of seed 1 the job ends with status OK after 363
engine cycles, its load reads run from cycle 194 to cycle 41,395 (41,202
cycles, with the repetition laps in the fold store of tf_rr), and the record
is taken in cycle 42,137. The test takes about 90 CPU seconds, and each of
the other four under 60.

LLR export
----------

A second passive monitor, ``tf_tb_out_mon`` (``dv/tb/tf_tb_out_mon.sv``), is
bound to the ports of tf_out. It logs each result taken from an engine
(``res_valid`` with ``res_ready``, with the job word and status) and the
``res_release`` that frees its result buffer. Together with the dispatches of
the scheduler monitor this gives the occupied engine cycles of each job, as
doc/scheduler.rst counts them. The count needs every engine to end its jobs in
the order of their dispatches, and the test fails when a job ends before an
earlier dispatched one or a release comes for an engine that holds no result.

A third monitor, ``tf_tb_load_mon`` (``dv/tb/tf_tb_load_mon.sv``), shows
where the engines of the utilization tests lose their cycles. It records
nothing unless the test runs with ``+load_trace``, for example
``dv/tb/run_jobs.sh dr_table_early 1 table_early --jobs 16 -- +load_trace``.
It then puts every engine cycle into one state (decoding, speculative
half-iteration, tail, next job in its fill or drain, table not ready, no
job), counts the read channel beats of the load path and of the table
loaders, and prints the totals over the span of the utilization figure with
one line per job (dispatch, fill, load end, table load, start and end). The
monitor checks nothing.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``top_fairness_200_export``
     - the jobs of ``top_fairness_200_short`` with LLR export on every job of
       the two weight-8 queues. The engine cycles of the completion records
       and the occupied engine cycles, from dispatch to ``res_release``, of
       every queue over the first 200 completions are each held to the lag
       bound of doc/scheduler.rst, and every job that completes is compared
       with the model, its exported LLRs bit-exact
   * - ``top_decode_export_random``
     - 36 random jobs on four random queues, all with LLR export: K = 40
       twice, 48, 56, 104, 264, the paced QPP sizes 1,000 and 1,032, 2,040
       and 2,056, then K drawn up to 2,048. Reads and write responses take 1
       to 120 cycles, and AW, W and B stall half of the cycles. Status,
       half-iterations, hard decisions, LLRs and HARQ output are compared with
       the model bit-exact, and the rest of the last beat of each area must be
       untouched
   * - ``top_export_errors``
     - queue 0 exports a K = 6,144 job whose LLR area has one beat in its
       middle third answered SLVERR, and a K = 8,960 job whose last LLR beat
       is answered DECERR, so that the error comes back after the last
       request. Queue 1 exports K = 2,056 to 8,960 beside them, and queue 0
       goes on with K = 1,032, posted behind the failing jobs, and with
       K = 8,960 after them. The memory is that of
       ``top_decode_export_random``. Each failing job must complete once,
       with BUS and 0 half-iterations and cycles, the queue must not enter
       its error state, and every other job is compared with the model
       bit-exact
   * - ``top_export_queue_reset``
     - queue 0 is reset once its K = 8,960 job has issued its first LLR
       burst, and again once its K = 6,144 job has issued 24 to 48 of its 192
       LLR beats, while queue 1 exports K = 2,056 to 8,960 under the same
       memory. The reset write must come before the record of the job and
       before its last LLR burst. The job completes once, with ABORTED or
       with its own status and then bit-exact output. At reset done every
       AXI transaction of the queue must have its response, and none may
       start before the next enable. Queue 0 then exports K = 8,960 and
       K = 1,032, bit-exact

Other tests export as well. ``Job`` of ``gen_jobs.py`` exports by default, so
most directed decode and corner tests write LLRs, mostly at K from 256 to 6,144,
``top_decode_qpp_odd`` at K = 40, 1,000, 1,032 and 8,920, and
``top_decode_table`` and ``codec_roundtrip`` at K = 40. The random profile
exports half of its jobs, and in ``corner_decode_random_w_first`` (seed 3)
one of them has K = 40. ``top_throughput_export`` exports 64 jobs of
K = 6,144 at a fixed read latency of 100 cycles without stalls.
``top_decode_window`` and ``corner_window_edge`` refuse an export that crosses
the window limit (WINDOW), and ``top_decode_abort`` resets the queue of a
K = 6,144 exporting job once its first output write is seen. The unit tests
``out_seed1``, ``out_seed2`` and ``out_errors`` cover K from 40 to 8,960 with
export on or off, random stalls and response latency, REGION and BUS
responses and queue aborts, against a fake engine.

``top_export_errors`` and ``top_export_queue_reset`` log every AXI4 burst with its response, taking
each B as the answer to the oldest open burst of its ID, and they watch the
completion ring for the record of each job. Every output burst must lie in
the hard-decision or LLR area of a job of its own queue, and every output
burst of a job must have its response before the W beat of its record, with
none after it. The other queue must have written output both before and
after each injected error response and each reset write.

One case is not covered at the top. The time from the last read of the
results to ``res_release`` is looked at only through the fairness bound,
which at 200 completions allows a weight-8 queue more than its whole share.

Formal proofs
-------------

Each proof is a harness that instantiates one unit at small sizes, drives its
inputs freely within the protocol of its neighbours and checks the ordering,
ownership and loss rules of the unit. Yosys reads the harness through
``read_slang``, which takes immediate assertions but not sequences. The
harness therefore writes each rule as a plain assertion over the bookkeeping
of the harness. The same rule is written again as a concurrent assertion in
the checker of the unit (``tf_fifo_chk``, ``tf_sch_chk``, ``tf_qm_cpl_chk``,
``tf_dma_chk``, ``tf_ilv_chk``), and the simulations check it at the sizes of
the block too.

``make formal`` runs all ``.sby`` files under ``dv/formal``, two proofs at a
time, and prints one line per proof with its engine, its bound and its run
time. It fails when a proof fails, when it does not finish within
``FORMAL_TIMEOUT`` (900 s) or when a tool is missing, because an undecided
proof is not a pass. A bounded proof (``bmc``) covers all traces from reset up
to its depth and nothing beyond it. An unbounded one (``abc pdr`` or
k-induction) covers all reachable states.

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
   * - ilv_net
     - tf_ilv_net, 3 lanes, 2 banks, FIFO depth 4, room 3
     - a solver-chosen entry is written once, at the pop its order predicts,
       with its data, and no FIFO overflows (doc/interleaver.rst)
     - smtbmc, k-induction at depth 4, 4 s
   * - ilv_net_lanes8
     - tf_ilv_net, 8 lanes, 2 banks, FIFO depth 16, room 8
     - the same
     - smtbmc, k-induction at depth 4, 76 s
   * - ilv_net_cover, ilv_net_lanes8_cover
     - the two above
     - reached: every lane sends to one bank in one cycle, and in the next
       cycle that bank holds depth - room + lanes - 1 entries (3, and 15 at
       eight lanes) with ``net_room`` low
     - smtbmc, cover at depth 8, 3 s each
   * - ilv_net_lanes16_rank
     - tf_ilv_net as tf_ilv sets it: 16 lanes, 16 FIFOs of depth 48, room
       32, with 1-bit entries
     - in any state, the rank of every lane among the lanes of its FIFO and
       the push count of every FIFO equal a count taken lane by lane, and on
       free inputs that count puts the entries of a cycle into consecutive
       columns from the write column
     - smtbmc with Bitwuzla, k-induction at depth 1, 113 s
   * - ilv_net_lanes16_column
     - the same, with the lane ranks cut free and taken from the rank proof
     - in any state, a column is written exactly when its distance from the
       write column is below the push count, with the entry of that rank
     - smtbmc with Bitwuzla, k-induction at depth 1, 60 s
   * - ilv_net_lanes16
     - the same, with the push counts and the column write enables and data
       cut free and taken from the two proofs above, and the registered stall
       of tf_ilv
     - the rules of ilv_net: a solver-chosen entry (the nth entry of one FIFO
       in one cycle) is written once, at the pop its order predicts, with its
       data, a FIFO writes in every cycle it holds entries, and no FIFO
       overflows
     - smtbmc with Bitwuzla, k-induction at depth 2, 185 s
   * - ilv_net_lanes16_cover
     - the same harness, nothing cut
     - reached: all 16 lanes send to one FIFO in one cycle, and in the next
       cycle that FIFO holds 46 entries (16 + 2 x 15) with ``net_room`` low
     - smtbmc with Bitwuzla, cover at depth 6, 68 s
   * - dma_window_check
     - tf_dma with clients 0 and 1 (the load path), 32-beat buffers, free
       regions for all eight queues, free requests, handshakes and AXI inputs
     - every request reaches the check's result with its client, queue,
       address and beats, and is accepted exactly when the region rule holds
       for its queue and region
     - smtbmc yices, k-induction at depth 1, 49 s
   * - dma_window_read, dma_window_write
     - the same harness, one engine each
     - every AR (AW) burst carries its request's queue on AxUSER, lies inside
       the window or HARQ partition that the request named, has 1 to 16 beats
       and stays in one 4 KB page
     - smtbmc yices, k-induction at depth 1, 74 s and 84 s
   * - dma_window_cover
     - the same harness
     - reached: a request ending exactly at its limit is accepted, requests
       ending one byte or one beat past it are refused, and a burst ending
       exactly at the limit is on AR or AW
     - smtbmc yices, cover at depth 12, 108 s
   * - dma_split
     - tf_dma_split, requests of 1 to 4,095 beats ending inside the 40-bit
       space, grants only with a burst
     - every burst lies inside its request with the request's queue, has 1 to
       16 beats in one 4 KB page, the next burst starts where it ends, and the
       last one ends the request
     - smtbmc yices, k-induction at depth 2, 4 s
   * - sch
     - tf_sch at 2 queues and one engine (two slots), decode jobs only, with
       the encoder and the demap job unit busy
     - progress and the deficit floor as below, dispatch into an empty slot
       only, one pop per cycle, and ownership: a popped job reaches its slot
       before the next pop, the job dispatched is the job popped, no job is in
       two slots, and the job that goes back to its queue is the cancelled one
     - abc bmc3, depth 23, 97 s
   * - sch_progress
     - tf_sch at 2 queues and one engine (two slots), decode jobs of K = 0
       at one or two iterations, weights 1 and 2, quantum 32, C = 4, caps 1
       to 3, either class, a correction clamp of 1 and no started slot
     - the progress bound of doc/scheduler.rst: at most 10 overtakes of a
       round-robin queue and 1 of a latency-class queue, a candidate decided
       before the other queue of its class is decided twice, a pop within 16
       counted cycles while a queue waits and a slot is free, and round-robin
       deficits from -20 to 85
     - smtbmc with Yices, k-induction at depth 10, 58 s
   * - cpl
     - tf_qm_cpl with jobs of queues 0 and 1, entries 0 to 7, rings of 1 to
       8 slots, free requests, DMA stalls and responses
     - a handle is freed once and only while the writer owns it, every owned
       handle is in a FIFO or a stage, completions of a queue go to
       consecutive ring slots, a response frees a handle of the queue of the
       oldest open write, and CPL_TAIL covers exactly the slots answered OK
     - smtbmc with Bitwuzla, k-induction at depth 6, 67 s

The times are the wall times that ``make formal FORMAL_JOBS=1`` printed for
one proof at a time on 8 shared cores, at a load average of about 21 for the
sch, sch_progress and cpl rows and of about 28 for the ilv and dma rows. The
four ilv_net_lanes16 rows were run one at a time by ``dv/formal/run.py --jobs
1``, the runner of ``make formal``, at a load average of about 20. They took
73, 38, 116 and 46 CPU seconds (rank, column, order, cover), 273 in all.

The scheduler proof is bounded because its progress rule counts to 16 and its
deficits are 24-bit sums, and PDR did not close the ownership rules alone
within 15 minutes. A head can first be seen in cycle 2 after reset, and a
pop needs a registered view, a decision and a fire, so the first pop comes in
cycle 4 and a violation of the progress rule needs at least 18 cycles. The
depth of 23 catches each stall of 16 counted cycles that starts within five
cycles of the first head, which covers the first jobs of both queues. Stalls
that need many refills first, and the deficit floor, which 23 cycles cannot
reach, are covered by the sch_mixed simulations with the same assertions in
``tf_sch_chk``. The harness keeps the weights to 1 or 3, the quantum to 64 or
256 and end reports below 2^17 cycles, which keeps the refill compares small
enough for the solver. Job handles are unique in the harness because the
entry counter of a queue does not wrap within 23 cycles.

The progress proof covers all reachable states of its reduced harness.
Its wait counters (the overtakes of each queue, the turn counts and the
counted cycles) are plain registers of the harness, asserted below their
bounds, so no liveness property is needed. The properties alone are not
inductive, and the harness also asserts the invariants that make them so:

* the charge pipeline and the holds of a queue whose charge is on its way,
* a positive deficit under each charged decision,
* the slot claims,
* the jobs in flight against the jobs outstanding at the ports,
* the round-robin pointers,
* the corrections still to come for each queue,
* for the overtakes, the credit and corrections that the other queue still
  has.

Each of these is proved with the rest. The estimate read at an end report is
cut free, so a correction is any value within the clamp of 1, and it is
applied or not. That
also corrects latency-class jobs, which tf_sch never does because they are
not charged, so the harness bounds only the deficits of round-robin queues.
The harness leaves out preemption: no slot reports a started job, so there is
no cancel, return or refund. The jobs are decode jobs of K = 0. Preemption
and ownership stay in the bounded proof, and corrections at the block's clamp
in the simulations and the deficit floor of ``tf_sch_chk``. The weights,
quantum, clamp and charges are chosen so that every refill uses the smallest
shift and each correction is below the smallest charge. With larger values
the same rules hold with larger bounds while the clamp stays below the
smallest charge, but those proofs have not been run. With the reset clamp of
the block the overtake bound does not hold (doc/scheduler.rst). As a check
that the counters count, the same harness was run once as a bounded check
from reset (``abc bmc3``) with the overtake bound lowered to 4. It fails at
cycle 26, where the weight-1 queue has been overtaken four times, so the
largest count lies between 4 and the proved 10.

The completion writer proof covers all reachable states. Its rules say that
each job taken gets one completion record, and only one, on the queue of the
job:

* a handle is freed once and only while the writer owns it,
* each owned handle is in a FIFO or a stage,
* the write of a record goes to the next slot of the ring of its queue,
* the response frees a handle of the queue of the oldest open write,
* no write is requested on a broken ring, and a record that waits there for
  its request is freed without one.

The harness asserts the invariants that make these inductive. Both FIFOs
keep their write pointer at the read pointer plus the count. Each place in
the writer (the two request FIFO entries, the two stages and the eight
outstanding entries) holds a distinct owned handle in the form the harness
gives it. The request and data flags, open-write queues, broken flags and
ring pointers of the harness match stage 2, the outstanding FIFO and the
per-queue registers of the writer. A write whose request is taken always
finds room in the outstanding FIFO. The FIFOs are mapped to flops before the proof
(``memory_map``), and with Bitwuzla the induction closes at depth 4. The
proof runs at depth 6, so that its base case from reset reaches the sixth
cycle, where a request that stage 1 drops (mutant M010) is first missed. PDR
(``abc pdr``) on the rules alone had proved two of them after 11 minutes, and
Yices on the strengthened harness gave no answer in 3 minutes.

The window proofs run on one harness, ``dv/formal/dma/tf_dma_window_formal.sv``,
which contains the whole of tf_dma. That is both engines, each with a
``tf_dma_check``, and ``tf_dma_intake``, ``tf_dma_split``, the arbiters, the
AR, AW and W FIFOs, the read and write buffers and ``tf_dma_busy``. It is
reduced by parameters only, to two clients and 32-beat buffers. The clients
are 0 and the load path, which keeps the priority of the load path in the
arbiters. The address path keeps its full widths. Addresses are 40 bits,
lengths 12 bits, and each of the eight queues has a window and a HARQ
partition. The regions are free but fixed for a run,
which the WC rule of the registers guarantees while a request of the queue is
open. Requests are free apart from 32-byte alignment, including zero beats and
requests running past the top of the address space. R and B are free in
every cycle (any ID, RLAST and response), which is more than an AXI slave
may do. Write data, strobes and read data are tied to zero, because no
address depends on them.

The harness tags each request at its client port with its queue and region.
It carries the tag beside the storage of the engine, using the pointers and
enables of the engine, through these places in turn:

#. the request FIFO and the three check stages,
#. from the check on, a record with the base and limit of its region, looked
   up when the request is checked,
#. the checked FIFO, the split and the AR or AW FIFO.

Each stage has an assertion that ties its content to its tag, which makes the
rules 1-inductive. The k-induction of both engines at once was stopped
unfinished after 7 minutes, and the proof is split in three.
``dma_window_check`` proves the assertions up to the result of the check,
for both engines. ``dma_window_read`` and ``dma_window_write`` take those as
assumptions and prove the rest for their engine. This is sound because
``dma_window_check`` proves them in all reachable states of the same
harness. The burst rule is asserted on AR and AW whenever valid is high, and
it therefore covers all bursts that the block issues.
In bytes the region rule is ``base <= address`` and
``address + 32 * beats <= limit``. The harness compares the end in beats
against the limit divided by 32 and rounded down, which is the same for
aligned addresses and keeps the sums at 36 bits. A request of zero beats is
refused, and a request that ends past the limit never enters the checked
FIFO, so it issues no burst. Its REGION answer is asserted in simulation
only, by ``a_rd_region_answer`` and ``a_wr_region_answer`` in ``tf_dma_chk``.
Next to them, ``a_ar_region`` and ``a_aw_region`` check each burst against
the region of the oldest accepted request of its ID, in all simulations that
contain tf_dma. ``dma_split`` proves the split alone, with its last burst
ending the request, which the window harness does not check.

Two deliberate faults, each applied to a copy of the RTL, show that these
proofs fail when the rule breaks. A check that accepts a request ending one
beat past its limit fails ``dma_window_check`` on ``a_result_verdict``, and a
bounded run of the same harness reaches the failure from reset in cycle 6.
The same copy fires ``a_ar_region`` in ``dma_random_seed1``. A split that
keeps one beat too many fails ``dma_split`` and ``dma_window_read`` on their
tail assertions. Note that ``dma_window_read`` and ``dma_window_write`` assume
what ``dma_window_check`` proves, so a fault in the check shows up in
``dma_window_check`` only.

The window proofs leave out the following. Regions do not change during a
run, so a window written between two jobs of a queue is not covered, and
only two clients compete for the check and the bursts. The REGION answer to
a refused request is checked in simulation, not proved. The 3- and 8-lane
write network proofs keep the loader's immediate stall.

The 16-lane proofs run tf_ilv_net with the sizes that tf_ilv gives it (16
lanes, 16 FIFOs of 48 entries, room 32), so the three-row column layout, the
row wrap and the stall threshold are the real ones. Only the entry is cut to
one bit. The network moves entries without looking at their bits, and the
solver picks every bit freely, so an entry that is dropped, written twice or
written in the place of another differs from the followed entry in some
trace. The harness lets lanes offer entries while ``net_room`` is high or
was high in the cycle before. This contains the registered stall of tf_ilv,
where a request formed in cycle c stops the units from cycle c + 1.
``tf_ilv_chk`` asserts that contract in every tf_ilv simulation
(``a_net_stall_kept``), together with the count bound that makes the proof
inductive (``a_net_room_kept``).

A single harness at these sizes, with nothing cut, was stopped unfinished
after 10 minutes with Yices and after 7 minutes with Bitwuzla, so the proof
is split in three. ``ilv_net_lanes16_rank`` checks the prefix count of
every FIFO against a count taken lane by lane. ``ilv_net_lanes16_column``
cuts the ranks free (yosys ``cutpoint``), assumes them equal to that count
and checks the column write enables and data. ``ilv_net_lanes16`` cuts the
push counts and the columns free, assumes the column rules and proves the
order, count and room of every FIFO. The rank and column rules are proved in
every state, not only in the reachable ones, so taking them as given leaves
out no trace of the real network. The column proof also assumes, for the hits
of every FIFO, that the lane-by-lane count fills consecutive columns, which
the rank proof shows once on free inputs.

Two deliberate test faults, applied to copies of tf_ilv_net outside
``rtl/``, show that the split proofs can fail. A network that drops the
entry of rank 15 (the sixteenth entry of a cycle for one FIFO) fails
``ilv_net_lanes16_column`` on ``a_column_write``. A read pointer that stays
on slot 39 for one pop in every lap, so that one entry is written twice,
fails ``ilv_net_lanes16`` on ``a_pointers``.

A failed assertion from ``abc pdr`` comes without a trace. To see one, run
the harness with ``mode bmc`` and the ``smtbmc`` engine, which writes a VCD
under ``build/formal/<proof>``.

Mutants
-------

``tools/mutants/mutants.tsv`` holds deliberate test bugs, each a one-line
change to an RTL file with the test that should catch it. ``make mutants``
runs ``tools/mutants/run.py``, which applies one row at a time to a copy of
the tree under ``build/mutants`` and runs the test of the row there. A row is
killed when its test fails on the copy. A row whose change cannot be
observed is shown equivalent instead. Its test column reads ``eqy``, and
``tools/mutants/prove.py`` proves the mutated module equivalent to the
original with eqy, for all runs that start with a reset. A row that survives
is listed with its reason either in ``known_survivors.tsv``, as an open gap,
or in ``waivers.tsv``, which allows two.

The proof sees the module alone, and all inputs are free. Where the mutant
is hidden only by what a neighbour drives, the row brings a wrapper,
``proofs/<id>.v``, that constrains the port in the same way as the
neighbour. The checker of the neighbour asserts the same rule in all
simulations that contain both units. The file ``proofs/<id>.eqy`` of the row
leaves the mutated register and the signals that guard it unmatched, so that
they end up in one partition and the solver sees how they relate.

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
   * - M039, M041
     - tf_dmp_job (miter, below)
     - tf_dma returns read beats, and tf_dmp_arb routes demapper groups to the
       unit, only while the unit holds a job whose three setup cycles are done
     - ``a_rd_beat_in_job`` and ``a_out_in_job`` in ``tf_dmp_job_chk``

A module that the row does not touch can be kept out of the proof as a black
box, named with its instance in the ``[blackbox]`` section of the ``.eqy``
file of the row. eqy then proves the nets into the box equal in gold and
gate and gives both designs the same free outputs. This holds only for a
module whose registers are all reset, because such a module answers the same
inputs with the same outputs. prove.py ties the reset pin of the box off in
the proof. Otherwise eqy would cut the reset net of the unit at the box and
start each partition from an arbitrary state. The pin carries the reset of
the wrapper in both designs. M015 keeps ``tf_qpp_check`` out in this way, so
that its 14 by 14 multiply need not be matched against itself. When the gate
instead loads ``qpp_f1`` from the wrong field, the partition of ``qpp_f1``
fails, which shows that the inputs of the box are compared.

Both rows merge their partitions per net instead of per bit, which brings
tf_qm_fetch from 3,216 partitions down to 310 and tf_rr_job from 916 to 182.
``python3 tools/mutants/run.py M008 M015 --jobs 1 --timeout 1800`` proved
M008 in 279 s and M015 in 119 s, each with two eqy jobs, on 8 shared cores at
a load average of about 30. Timed alone, prove.py used about 90 s of CPU for
M008 and 40 s for M015.

On tf_eng_result, when it held 256-bit beats in eight banks, eqy was still
splitting the design into its per-bit fragments after ten minutes, before
any merge could apply. Such a row brings ``proofs/<id>.miter`` instead of an
``.eqy`` file, and ``tools/mutants/miter.py`` proves a SymbiYosys miter of
the two designs:

* Each RAM wrapper instance is cut out of both designs. Its read data is a
  free input shared by gold and gate, and its inputs are asserted equal
  whenever the RAM uses them (an address with its enable, write data with
  its write enable). The contents of the two RAMs therefore cannot part.
* Each other register of gate is cut as eqy cuts a matched one. Its readers
  take the value of gold, and its value is asserted equal to that of gold.
  While the assertions hold, the cut changes nothing, and the flattened miter
  folds all the logic that the two designs share.
* The registers that the row names stay apart, and the row gives the guarded
  invariants that relate them. Each register starts equal to its twin except
  those named by the row, which start free.

The miter is then proved by k-induction at depth 1 with Bitwuzla.

The ``[contract]`` section of the row may read the registers of gold as well
as the inputs, because gate shares them. A rule such as "no read beat during
the setup of a job" can therefore be written against the state of the unit.
An optional ``[observe]`` section names an output together with its valid.
Such an output is compared only while the valid of gold is high, and the
valid itself is still compared in each cycle. It is used only where all
readers of the port take the payload with its valid, and the file of the row
names those readers.

M022 drops the reset of ``result_base[5]`` in tf_eng_result. The base is
loaded by result_clear and is only used to place result writes of bank 5,
and tf_eng writes no result before the first result_clear after reset. The
miter assumes that, by dropping all writes out of reset before the first
clear, and ``a_write_after_clear`` in ``tf_eng_result_chk`` asserts it in all
simulations that contain the engine. Writes in reset are left free, because
the checker is off in reset. Until the first clear, the base, the stage-1
position and the stage-2 write index, bit and forwarded word of bank 5 may
differ between the two designs, and the invariants say when they agree.

On the banks of 64-bit words the proof took 24 s of wall time (13 s of CPU)
at a load average of about 25 on 8 cores (``python3 tools/mutants/run.py
M022``, the row as ``make mutants`` runs it). As a check that the miter is
not vacuous, a mutant that loads a wrong base
for bank 5 at result_clear fails the same miter in a bounded run from reset
(the bank-5 RAM write differs three cycles in), and M022 without the contract
fails its induction.

Rows of the newer units
~~~~~~~~~~~~~~~~~~~~~~~

Rows are drawn by ``tools/mutants/draw.py``, which lists each line of the
folder of a unit that an operator can change, shuffles the list with a fixed
seed and picks an operator per line at random. The rows of tf_dmp_job,
tf_dmp_arb, tf_end_merge and tf_qpp_check (M039 to M050) come from one draw
with seed 1 over each of ``rtl/dmp``, ``rtl/top`` and ``rtl/common``, made
against a copy of the table. For each file the first three rows in draw
order were taken. Where all three were of one kind, the first row of the
other kind replaced the third (for tf_dmp_job, whose first three were
datapath rows). The end-merge rows carry the unit ``tf_top``, because run.py
picks the file list by unit and ``rtl/top`` has no list of its own.

The two rows of tf_eng_result's banks of 64-bit words (M068 and M069) come
from ``draw.py --units eng --modules tf_eng_result --count 2`` with seed 1,
where ``--modules`` keeps only the named files of the units. M068 inverts the
reset condition of the stability flags, so ``result_changed`` never rises,
and M069 swaps the two LLR copies on the read side. ``python3
tools/mutants/run.py M068 M069`` kills both with tf_eng (a job that stops
after 3 half-iterations where the model runs 6, and a wrong LLR).

Three of these rows needed a new check:

* M042 lets tf_dmp_arb drop its grant while a group waits at a stalled
  demapper, and the demapper input changes under a valid. The checker of the
  arbiter asserts that the input holds until it is taken (``a_in_held`` in
  ``tf_dmp_arb_chk``).
* M046 resets the last source served to 3, past the last source, and a
  report from source 0 that waits alone after reset is not served. The
  end-merge testbench starts with one report from each source alone, each
  after a reset.
* M048 breaks the first power of the reduction in the QPP check in a way
  that shows only for K above 8,192. The QPP vectors add each even f2 at
  K = 8,960 with a random f1 coprime to K (4,480 pairs), each verdict taken
  from the permutation of the model.

The results below were measured by
``python3 tools/mutants/run.py --jobs 2 M039 ... M050`` on the shared machine
(load average about 30 on 8 cores). The time of a row is its wall time,
including the copy, the lint and the build of the test.

.. list-table::
   :header-rows: 1

   * - row
     - file, line
     - operator, kind
     - test
     - result
     - time
   * - M039
     - tf_dmp_job.v, 223
     - invert_condition, datapath
     - dmp_job_basic, then eqy
     - survives, then proved equivalent (miter)
     - 145 s
   * - M040
     - tf_dmp_job.v, 217
     - constant_off_by_one, datapath
     - dmp_job_basic, then eqy
     - survives, then proved equivalent (miter)
     - 141 s
   * - M041
     - tf_dmp_job.v, 168
     - drop_reset_assignment, control
     - dmp_job_basic, then eqy
     - survives, then proved equivalent (miter)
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
     - end_merge_random, then eqy
     - survives, then proved equivalent (miter)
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

The four rows that survived their tests are proved equivalent with miters
(``proofs/M039.miter``, ``M040``, ``M041`` and ``M047``), which run.py
settles in 4 to 15 s of wall time each. Their times in the table are those
of the test runs above. M040 needs no contract at all, because
the narrowed zero extension folds to the same constant. M039 and M041 hold
only because nothing reads the two registers before the setup of the
first job is done, so their contract drops read beats and demapper groups
outside a job past its setup, as ``a_rd_beat_in_job`` and ``a_out_in_job``
assert in simulation. M041 also compares ``job_in_count`` only with
``job_in_valid``, because tf_dmp carries the count down its setting
pipeline next to the valid bit. M047 compares the merged payload only with
``end_valid``. Its readers are tf_qm_cpl, which selects the end report only
with ``end_valid``, tf_sch_deficit, which reads the estimate and registers
the handle and cycles only on ``end_valid && end_ready``, and tf_out_stats,
which registers them only on the same accept. An eqy proof of M047 did not
hold, because eqy cut ``end_valid`` free in the payload partitions, and
the miter has no partitions to cut. M044 is proved with a proof file that
keeps the grant flag and the owner together and puts the wide pass-through
buses in one partition, which brought its wall time from 12 minutes to
about one.

As a check that these proofs are not vacuous, M039 and M041 fail without
their contract, and M047 fails when the payload is compared in every cycle.
Each of the three also fails for a gate that does change the value (the
rounding of the last write request dropped for M039, bit 0 of the last chunk
flipped for M041, and row M045 for the file of M047), and the M039 mutant
fails the file of M040, which keeps no register apart.

``a_rd_beat_in_job`` and ``a_out_in_job`` held in the four dmp_job tests and
in 27 top-level tests with the real DMA and demapper. These are all
``codec_*`` and ``corner_*`` tests, ``top_drain_and_reset`` (seeds 1 and 5),
``top_decode_abort`` and ``dr_harq_preempt``. The reset corner tests reset
the block under decode traffic only, and no test resets it in the middle of
a demap job, when the rule is most at risk. Written to require the first
setup cycle instead, the read-beat assertion fails ``dmp_job_basic`` at its
first beat, which shows that it is evaluated. With the contract placed
behind the declarations of the registers of the two designs, M022 is still
proved (42 s of wall time, 22 s of CPU).

A row costs about the CPU time of the build and run of its test, because
run.py builds in a fresh copy. Timed around ``python3 dv/run_tests.py NAME``
with the build folder of the test removed first, that is 51 s for
``dmp_job_basic``, 25 s for ``end_merge_random`` and 52 s for
``tf_qpp_check``, and the proof of M044 takes 22 s. In ``tf_qpp_check`` the
verdicts of the model for the 4,480 added pairs take about 15 s, at 3.4 ms
per pair at K = 8,960.

Rows of the datapath files
~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M001 to M050 held 17 datapath rows against 32 control rows, so the next
draw was made in the datapath files only. draw.py takes ``--modules``, which
draws only from the named files of the listed units, and ``--kind``, which
keeps only the lines and operators of one kind. The kind comes from the word
rule of the script: a line that names a valid, state, count or similar
signal is control, and so is each dropped reset. Rows M051 to M066 come
from

.. code-block:: sh

   python3 tools/mutants/draw.py --units eng dmp enc rr out \
       --modules tf_maxstar tf_map_acs tf_map_llr tf_itc_crc tf_ilv_qpp \
                 tf_dmp_metric tf_dmp_tree tf_enc_rsc tf_rr_harq tf_out \
       --kind datapath --count 16 --seed 1

and were entered in the table before any of them ran. The shuffle fell on
six of the ten files, with five rows in tf_ilv_qpp, four in tf_out, three in
tf_itc_crc, two in tf_maxstar and one each in tf_enc_rsc and tf_map_acs. M060 in tf_map_acs
narrows a sign extension, which Verilator's lint rejects as a width
mismatch, so it left the table. M067 replaces it, drawn the same way with
``--count 1 --seed 2`` while M060 was still in the table, so that its line
could not come back. tf_out was drawn from as a whole, not only its packing.
The word rule calls ``if (take)`` in tf_out (M066) and the start of the CRC
reads (M062) datapath, although both belong to the sequencing.

Each row names a unit test. The results below were measured by
``python3 tools/mutants/run.py --jobs 2 --timeout 1200 M051 ... M066``, and
M067 and the proved rows by a second run,
``python3 tools/mutants/run.py --jobs 2 --timeout 1200 M067 M039 M040 M041
M047 M056 M058 M061 M064``, on the shared machine. Times are wall and CPU
seconds of the whole row, with the copy, the lint and the build of the test.
For a proved row they are those of the proof.

.. list-table::
   :header-rows: 1

   * - row
     - file, line
     - operator
     - test
     - result
     - wall, CPU
   * - M051
     - tf_itc_crc.v, 68
     - constant_off_by_one
     - tf_eng
     - killed, CRC verdict differs from the model
     - 237 s, 213 s
   * - M052
     - tf_out.v, 374
     - constant_off_by_one
     - out_seed1
     - killed, LLR byte wrong
     - 26 s, 30 s
   * - M053
     - tf_maxstar.v, 50
     - swap_mux_arms
     - map_maxstar
     - killed, 5,239,256 of 7,207,528 checks fail
     - 34 s, 32 s
   * - M054
     - tf_ilv_qpp.v, 157
     - invert_condition
     - tf_ilv
     - killed, a permutation flagged as none
     - 170 s, 148 s
   * - M055
     - tf_enc_rsc.v, 35
     - invert_condition
     - enc_main_s1
     - killed, 72 errors in 42,471 checks
     - 93 s, 58 s
   * - M056
     - tf_ilv_qpp.v, 130
     - constant_off_by_one
     - tf_ilv, then eqy
     - survives, then proved equivalent (miter)
     - 13 s, 6 s
   * - M057
     - tf_ilv_qpp.v, 158
     - constant_off_by_one
     - tf_ilv
     - killed, a non-permutation not flagged
     - 274 s, 152 s
   * - M058
     - tf_out.v, 268
     - constant_off_by_one
     - out_seed1, then eqy
     - survives, then proved equivalent (miter)
     - 55 s, 28 s
   * - M059
     - tf_ilv_qpp.v, 198
     - constant_off_by_one
     - tf_ilv
     - killed, a permutation flagged as none
     - 220 s, 121 s
   * - M061
     - tf_out.v, 259
     - constant_off_by_one
     - out_seed1, then eqy
     - survives, then proved equivalent (miter)
     - 53 s, 27 s
   * - M062
     - tf_itc_crc.v, 67
     - constant_off_by_one
     - tf_eng
     - killed by the testbench's cycle watchdog
     - 566 s, 322 s
   * - M063
     - tf_maxstar.v, 51
     - swap_mux_arms
     - map_maxstar
     - killed, 1,129,164 of 7,207,528 checks fail
     - 48 s, 29 s
   * - M064
     - tf_itc_crc.v, 57
     - constant_off_by_one
     - tf_eng, then eqy
     - survives, then proved equivalent (miter)
     - 3 s, 2 s
   * - M065
     - tf_ilv_qpp.v, 152
     - constant_off_by_one
     - tf_ilv
     - killed, a position differs from the model
     - 247 s, 143 s
   * - M066
     - tf_out.v, 301
     - invert_condition
     - out_seed1
     - killed, write request without a job
     - 54 s, 29 s
   * - M067
     - tf_dmp_metric.v, 59
     - less_to_less_equal
     - dmp_random_s1
     - killed by ``llr_accuracy`` in ``tf_dmp_chk``
     - 209 s, 101 s

The four survivors each change the reset value of a register that is loaded
before anything reads it, and their miters keep that register apart with one
invariant. ``qpp_f2_q`` (M056) is loaded by every ``qpp_start``, which leaves
STATE_IDLE for good, and is read only outside STATE_IDLE. ``llr_offset``
(M058) and ``out_llr_base`` (M061) are loaded by every take and read only in
the states after it. ``crc_chunk`` (M064) is set by every ``crc_start``,
the only way that ``crc_read`` rises, and is read only with ``crc_read``,
in tf_itc_crc and in tf_eng_result, so the output is compared only with
``crc_read``. None of the four needs a contract. Each miter fails for a gate
that loads a wrong value at the take or start instead (``llr_offset`` of 1,
``out_llr_base`` off by one, ``qpp_f2`` with bit 1 flipped, ``crc_chunk`` of
1). The invariant therefore does not carry the proof on its own.

The first run used 1,688 CPU seconds for M051 to M066 and the second 186 for
its nine rows, of which M067 took 101. The tf_eng rows cost the most,
because the engine testbench takes about 200 CPU seconds to build and run,
and M062 runs on to the watchdog at 3,000,000 cycles. The tf_ilv rows take
about 150 s each. All other rows, and all proofs, take under two minutes.

With the rows of tf_eng_result (M068, M069) and of the word-wide soft
buffers (M071, M072), and without M012 and M013, whose lines left with the
byte-wide buffers, the table holds 67 rows, 34 datapath and 33 control. One
whole ``make mutants``, inside a run of ``bash .ci/run``, killed 51 of them,
proved 14 equivalent (M008, M015, M018, M023 and M044 with eqy, the other
nine with a miter) and found M004 and M019 surviving, which are the two
waivers. None is open. The run took 4,499 CPU seconds.

Short tests of the rows
~~~~~~~~~~~~~~~~~~~~~~~

Most of the CPU time of a row goes into the build of its testbench in the
fresh copy, and a row whose mutant hangs its test runs on to the watchdog.
The rows of tf_ilv, the engine, tf_rr and tf_qm therefore name short tests of
their own, each in the test list of its unit, so ``make test`` runs them too
on the unchanged RTL:

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
     - watchdog
   * - ``tf_ilv_qpp_check``
     - the four QPP pair checks of the tf_ilv testbench (``+cases=check``),
       two pairs that permute and two that do not
     - 5,000 cycles
   * - ``tf_ilv_qpp_small``
     - the QPP half-iterations at K = 40, 48 and 104 (``+cases=qpp_small``)
     - 2,000 cycles
   * - ``tf_ilv_table``
     - the table cases of the tf_ilv testbench with reuse, invalidation and
       the table errors (``+cases=table``)
     - 150,000 cycles
   * - ``tf_eng_short``
     - four engine jobs of ``dv/tests/cases/eng_short.txt``: K = 40, a
       K = 1,024 job ended by its CRC, a CCSDS table job and a CCSDS job
       ended by stability
     - 10,000 cycles
   * - ``tf_eng_odd``
     - one engine job of ``dv/tests/cases/eng_odd.txt`` at K = 1,032,
       whose two segments of 65 and 64 steps start pairs on odd steps
     - 4,000 cycles
   * - ``tf_eng_qpp_verdict``
     - five K = 1,000 engine jobs of ``dv/tests/cases/eng_qpp_verdict.txt``:
       a clean job ended by its CRC in half-iteration 1, the same frame with
       the pair f1 = 3, f2 = 2 that does not permute under CRC, both and no
       early termination (TABLE each), and a job after them
     - 20,000 cycles
   * - ``rr_short``
     - three small tf_rr jobs of ``dv/tests/cases/rr_short.txt`` (code block,
       HARQ combining, natural order with HARQ store)
     - 3,000 cycles
   * - ``qm_regs``
     - tf_qm alone behind the AXI4-Lite master: the reset value of every
       register of the table in the interface specification, writes ignored
       by RO registers, three random writes read back from every RW and WC
       register, CPL_HEAD kept through the first enable after reset, and
       the window, HARQ and ring registers of each disabled queue refused
       with SLVERR while ``dma_queue_busy`` keeps it from idle, then taken
       once it is idle
     - 40,000 cycles
   * - ``qm_cpl_broken_ring``, ``qm_cpl_seed2``
     - tf_qm_cpl alone with a DMA model, seeds 1 and 2: a refused record
       write while the next record of its queue waits in stage 2 for its
       request (dropped without a write, as is a later one), a refused write
       whose next record has its request taken and its beat held (written,
       CPL_TAIL kept), a queue reset that starts the ring again at slot 0,
       then 3,000 random jobs on the three job ports with request, beat and
       response stalls and 2% error responses. Records, addresses, phases,
       frees, done and error reports and CPL_TAIL are checked against the
       completion ring rules of the interface specification
     - 60,000 cycles

The testbench of tf_ilv takes ``+cases=`` with a list of its case groups
(``qpp_small``, ``qpp``, ``check``, ``pair_change``, ``table``, ``abort``),
and all of them run without it, as in ``tf_ilv``. ``+max_cycles=`` sets its
watchdog. Each watchdog is three to four times the cycles of the test on the
unchanged RTL. ``qm_regs`` takes its expected values from the register table
of the interface specification, not from the RTL, and it fails on any DMA
request or queue head, because every ring stays empty.

The unit builds of tf_ilv, the engine, tf_rr and tf_qm compile at ``-O0``
when ``TF_TB_OPT_FAST`` says so, which run.py sets for every row. The
engine testbench builds at ``-O1`` otherwise. tf_ilv always builds at ``-O0``. Its build at ``-Os`` took 305 CPU seconds against
64 at ``-O0``, and both seeds of ``tf_ilv`` then run in 39 CPU seconds.

The testbenches of tf_dmp and tf_map (``tb_map``) also compile at ``-O0``
under ``TF_TB_OPT_FAST``, and the tf_dma testbench always does. The other
unit testbenches keep ``-Os`` in the rows, because ``-O0`` saved nothing or
cost more there. The table gives the CPU seconds of a build from nothing
without ccache followed by the row's test, and of the test run again on the
finished build, measured one at a time on the shared machine:

.. list-table::
   :header-rows: 1

   * - testbench and test
     - ``-Os`` build and test
     - ``-Os`` test
     - ``-O0`` build and test
     - ``-O0`` test
   * - tf_dmp, ``dmp_random_s1``
     - 49.0
     - 2.9
     - 34.6
     - 4.6
   * - ``tb_map``, ``map_model``
     - 57.6
     - 4.6
     - 43.7
     - 7.6
   * - tf_enc, ``enc_main_s1``
     - 24.9
     - 1.0
     - 23.0
     - 2.1
   * - tf_dmp_job, ``dmp_job_basic``
     - 22.0
     - 0.3
     - 20.6
     - 1.1
   * - ``tb_map_acs``, ``map_acs``
     - 24.9
     - 6.0
     - 23.1
     - 6.5
   * - tf_end_merge, ``end_merge_random``
     - 10.7
     - 0.1
     - 10.2
     - 0.1
   * - tf_sch, ``sch_fair``
     - 33.7
     - 3.4
     - 61.1
     - 38.5
   * - ``tb_maxstar``, ``map_maxstar``
     - 13.9
     - 1.8
     - 18.5
     - 9.4
   * - tf_qpp_check, ``tf_qpp_check``
     - 16.7
     - 7.4
     - 20.8
     - 10.7
   * - tf_fifo, ``tf_fifo``
     - 11.8
     - 0.1
     - 12.2
     - 0.3

A row recompiles through ccache only the files that its change touches, so
a saving of one or two seconds on a whole build does not outlast the slower
test. The tf_out testbench was left as it is, because tf_out is being
redesigned.

``dma_random_seed1``, the test of the tf_dma rows, sets its watchdog to
60,000 cycles with ``+watchdog=`` instead of the default 400,000. M006 keeps
the region check of tf_dma_check from ever answering, so its traffic never
finishes and the row ends at the watchdog, now in 16 CPU seconds instead
of 39.

The rows below were run again after these changes with
``python3 tools/mutants/run.py --jobs 2`` and the ccache of the earlier whole
table, which held no ``-O0`` objects of tf_dmp or ``tb_map``:

.. list-table::
   :header-rows: 1

   * - rows
     - test
     - CPU seconds before
     - after
   * - M025, M030, M085
     - ``map_model``
     - 60, 44, 38
     - 38, 37, 29
   * - M035, M037, M038, M067
     - ``dmp_random_s1``, ``dmp_random_s2``
     - 39, 30, 19, 43
     - 24, 21, 13, 24
   * - M003, M004, M005, M006
     - ``dma_random_seed1``
     - 29, 29, 15, 39
     - 25, 25, 13, 16

Each row ended as before: M004 survives and is waived, M085 survives (it
was a known survivor then and is now the second waiver), and the others are
killed by the same checks.

Before these changes, one whole ``make mutants MUTANT_JOBS=2
MUTANT_TOP_JOBS=1`` on the shared machine, with an empty ccache at the
start, ran the 75 rows in 21 min 37 s and 1,955 CPU seconds (user and
system, ``/usr/bin/time -v``). It killed 53, proved 19 equivalent, and left
M004 and M019 as the two waivers and M085 as the known survivor. The
costliest row is the miter proof of M077 (210 CPU seconds), then the first
engine row M024 (108), which builds the engine testbench and runs to the
watchdog of ``tf_eng_short``, and the tf_ilv rows M026, M073, M074 and M029
(64 to 81 each). Every other row took 60 or less.

After these changes the same command ran the table in 11 min 2 s and 1,695
CPU seconds, with the same verdict for every row. The 11 rows of tf_dmp,
``tb_map`` and tf_dma took 252 CPU seconds against 385 before, and the 64
unchanged rows 1,442 against 1,571, which shows the spread of the shared
machine.

The rows were run with ``python3 tools/mutants/run.py --jobs 2`` and a ccache
folder that was empty at the start of each run, so the first row of a
testbench built it whole and the others reused the files that their change
left alone, as in ``make mutants``. CPU seconds are those of the whole row.

Rows of the export path
~~~~~~~~~~~~~~~~~~~~~~~

With the row ring and the export tiles, tf_out became three files (tf_out,
tf_out_read and tf_out_write), and the lines of M019, M020, M021, M052,
M058, M061 and M066 are gone. These rows left the table, M019 with its
waiver and M019, M058 and M061 with their proof files, so M004 is the only
waiver left. M076 is now on line 216 of tf_eng_result.v, where the
formatter aligns it with a neighbour and its text gained a space. M023,
M094 and M099 moved to new lines with the same text. Rows M090 to M101 come
from

.. code-block:: sh

   python3 tools/mutants/draw.py --units out \
       --modules tf_out tf_out_read tf_out_write --count 12 --seed 1

and each names the shortest test that kills it, out_errors (240 random jobs
with many write errors, about 2 s of simulation). Four rows change a reset
value or a zero extension that no output can see, and each is proved with a
miter. The results below were measured by ``python3 tools/mutants/run.py
--jobs 2 --timeout 1200`` with the rows named, on the shared machine.

.. list-table::
   :header-rows: 1

   * - row
     - test
     - result
     - CPU seconds
   * - M007
     - ``qm_regs``
     - killed, CPL_HEAD cleared by the first enable
     - 39
   * - M009
     - ``qm_regs``
     - killed, WIN_BASE_LO reads 0x20 after reset
     - 38
   * - M011
     - ``qm_regs``
     - killed, CORRECTION_CLAMP reads 0x11000 after reset
     - 18
   * - M014
     - ``rr_short``
     - killed by the watchdog at 3,000 cycles
     - 40
   * - M024
     - ``tf_eng_short``
     - killed by the watchdog at 10,000 cycles
     - 115
   * - M026
     - ``tf_ilv_table``
     - killed, a read target differs from the model
     - 80
   * - M027
     - ``tf_eng_short``
     - killed by ``a_half_in_started_slot`` in ``tf_eng_chk``
     - 106
   * - M029
     - ``tf_ilv_qpp_check``
     - killed, a pair that does not permute is not flagged
     - 69
   * - M051
     - ``tf_eng_short``
     - killed, CRC verdict differs from the model
     - 65
   * - M057
     - ``tf_ilv_qpp_check``
     - killed, a pair that does not permute is not flagged
     - 37
   * - M059
     - ``tf_ilv_qpp_check``
     - killed, a pair that permutes is flagged
     - 27
   * - M062
     - ``tf_eng_short``
     - killed by ``a_crc_scan_before_barrier`` in ``tf_itc_chk``
     - 59
   * - M068
     - ``tf_eng_short``
     - killed, the stability job stops after 3 half-iterations instead of 6
     - 29
   * - M072
     - ``rr_short``
     - killed by the watchdog at 3,000 cycles
     - 41
   * - M073
     - ``tf_ilv_qpp_small``
     - killed, a read target differs from the model
     - 63
   * - M074
     - ``tf_ilv_qpp_small``
     - killed, a read target differs from the model
     - 62
   * - M081
     - ``tf_ilv_qpp_small``
     - killed, a result of half-bank 0 differs
     - 14

The first short list of the engine lacked the stability job, and M068
survived it. With ``qm_regs``, no row builds the whole top any more.

M087 is the reset of ``qpp_f2_q`` in tf_ilv_qpp, the line of the former M056
with other spacing. It keeps the miter of M056 and is proved in 4 CPU
seconds.

The 32-row stream 0 windows of the fill brought M088 (the word valid bits
of a stream 0 window in tf_rr_window) and M089 (the word 1 bank select of
tf_rr_route), drawn with ``draw.py --lines``. ``run.py M088 M089 M072 M015``
killed the first three with ``rr_ci_seed1`` (the two new rows were numbered M087 and M088 in that run) and proved M015, whose lines had
moved. The streaming rule of the HARQ output is a wire declaration, which
``draw.py`` does not draw from, and ``cb_stream_over`` of ``rr_ci.txt``
fails if the rule leaves out the lanes before k0.

The rows of the export unit are these.

.. list-table::
   :header-rows: 1

   * - row
     - file, line
     - operator
     - test
     - result
   * - M090
     - tf_out_read.v, 372
     - constant_off_by_one
     - out_errors
     - killed, release of an engine that holds no result
   * - M091
     - tf_out_write.v, 133
     - constant_off_by_one
     - eqy
     - proved (miter), request_queue is seen only with its valid
   * - M092
     - tf_out_write.v, 137
     - constant_off_by_one
     - out_errors
     - killed, write request outside the areas of the jobs
   * - M093
     - tf_out_read.v, 175
     - constant_off_by_one
     - out_errors
     - killed by ``a_ring_write_allocated`` in tf_out_chk
   * - M094
     - tf_out.v, 307
     - constant_off_by_one
     - out_errors
     - killed, a job ends ABORTED instead of with its own status
   * - M095
     - tf_out_read.v, 247
     - constant_off_by_one
     - eqy
     - proved (miter), job_engine is read only after the first job
   * - M096
     - tf_out_write.v, 255
     - constant_off_by_one
     - eqy
     - proved (miter), the same sum with one bit less of extension
   * - M097
     - tf_out_read.v, 391
     - invert_condition
     - out_errors
     - killed, LLR byte wrong
   * - M098
     - tf_out_write.v, 291
     - invert_condition
     - out_errors
     - killed, ``wr_last`` misplaced
   * - M099
     - tf_out.v, 326
     - constant_off_by_one
     - out_errors
     - killed by the testbench's cycle watchdog (no job ends)
   * - M100
     - tf_out_read.v, 321
     - constant_off_by_one
     - out_errors
     - killed by ``a_ring_write_allocated`` in tf_out_chk
   * - M101
     - tf_out_read.v, 251
     - constant_off_by_one
     - eqy
     - proved (miter), hard_allocated is read only after the first job

With these rows the table held 82 rows, 41 datapath and 41 control.

Rows of the radix-4 engine
~~~~~~~~~~~~~~~~~~~~~~~~~~

The logic that the radix-4 release added held few rows, so M102 to M115 were
chosen by hand on its lines, one realistic slip per line with an operator of
``draw.py``. They cover the init path and the late correction of the ACS
array, the pair steps, the window hand-over and the single-step tail of
tf_map, the lane order of odd windows in tf_map_buffer, the paced second read
and the half selection of tf_ilv, the odd entry of the QPP position table,
the set select of the table banks, the even and odd word RAMs of the slots,
the first half-iteration flag of the array, and the lane swap and the write
forwarding of the result banks. The kind follows the word rule of
``draw.py``. The new text of M112 was written by hand, because the operator
of ``draw.py`` does not parse a mux whose arms hold part selects.

Each row names the shortest unit test that kills it, and M112 needed a new
one. It reads the even word RAM of the slots at the address of the first word
of a pair, which is wrong only when the pair starts on the last step of an odd
word and ends in the next, even word. Every job of ``tf_eng_short`` is a
short sub-block (M of at most 128) whose beta pairs start on even steps, so
no pair crosses such a boundary, and ``tf_eng_short`` passes with the mutant.
``tf_eng_odd`` runs one LTE job at K = 1,032 (``dv/tests/cases/eng_odd.txt``)
and checks its extrinsics and results against the model. With M = 129 the
two segments have 65 and 64 steps, segment 0 ends on a window of one step,
and the pairs of segment 1 start on odd steps, such as 79 and 80 in words 9
and 10. The job takes about 1,150 cycles, and the watchdog is 4,000.

.. list-table::
   :header-rows: 1

   * - row
     - file, line
     - operator, kind
     - test
     - result
     - CPU seconds
   * - M102
     - tf_map_acs.v, 148
     - swap_mux_arms, datapath
     - ``map_acs``
     - killed, 6 of 6 runs differ from the model
     - 229
   * - M103
     - tf_map_acs.v, 253
     - constant_off_by_one, datapath
     - ``map_acs``
     - killed, the 4 runs with a correction differ from the model (the
       max-log runs add no offset, so nothing carries)
     - 225
   * - M104
     - tf_map.v, 254
     - swap_and_or, datapath
     - ``map_model``
     - killed, 7 of 7 cases differ from the model
     - 240
   * - M105
     - tf_map.v, 272
     - swap_and_or, control
     - ``map_model``
     - killed, the 5 cases of two segments differ from the model
     - 244
   * - M106
     - tf_map.v, 519
     - swap_mux_arms, control
     - ``map_model``
     - killed, 7 of 7 cases differ from the model
     - 21
   * - M107
     - tf_map_buffer.v, 137
     - swap_mux_arms, datapath
     - ``map_model``
     - killed, 7 of 7 cases differ from the model
     - 148
   * - M108
     - tf_ilv.v, 322
     - equal_to_not_equal, datapath
     - ``tf_ilv_qpp_small``
     - killed by ``a_half_bank_read`` in ``tf_ilv_chk``
     - 75
   * - M109
     - tf_ilv.v, 520
     - swap_mux_arms, datapath
     - ``tf_ilv_qpp_small``
     - killed, a lane 1 read differs from the model
     - 54
   * - M110
     - tf_ilv_qpp.v, 156
     - swap_and_or, control
     - ``tf_ilv_qpp_small``
     - killed, a read tag differs from the model
     - 17
   * - M111
     - tf_ilv_table.v, 197
     - equal_to_not_equal, datapath
     - ``tf_ilv_table``
     - killed, a read target differs from the model
     - 25
   * - M112
     - tf_eng_slots.v, 51
     - swap_mux_arms, datapath
     - ``tf_eng_odd``
     - killed, the Lp read of step 96 differs (``tf_eng_short`` passes)
     - 103
   * - M113
     - tf_eng_array.v, 86
     - constant_off_by_one, control
     - ``tf_eng_short``
     - killed, an extrinsic differs from the model
     - 68
   * - M114
     - tf_eng_result.v, 138
     - swap_mux_arms, control
     - ``tf_eng_short``
     - killed by ``a_write_in_sub_block`` in ``tf_eng_result_chk``
     - 27
   * - M115
     - tf_eng_result.v, 316
     - equal_to_not_equal, datapath
     - ``tf_eng_short``
     - killed by ``a_no_same_address`` in ``tf_ram_1r1w_chk``
     - 30

M102 to M105 were run by ``python3 tools/mutants/run.py --jobs 2 --timeout
1200`` with the four rows named, with ccache and a cache folder that was
empty at the start, at a load average of 40 to 55 on the shared machine. The
other rows were run one at a time (``--jobs 1``) with the same cache, and M112
beside them in a folder of its own. CPU seconds are those that run.py gives
for the whole row, with the copy, the lint, the build and the test.

M123 (``tf_ilv_load.v``, line 210, ``swap_and_or``, datapath) lets a load
stop its requests only when its queue is aborted and a beat has also come
back with an error. ``tf_ilv_table`` kills it: after the BUS beat of its
K = 8,960 fault case the loader asks for the next burst, which the DMA model
of the testbench flags. It was run alone with ``python3 tools/mutants/run.py
--jobs 1 --timeout 1200 M123`` in 153 CPU seconds.

The 14 rows used 1,506 CPU seconds, well above the 400 that were planned for
them. Most of it went into the first build of ``tb_map_acs`` and ``tb_map``,
which M102 to M105 each made whole under that load, at about 230 CPU seconds
a row. The same builds took 25 and 44 CPU seconds when measured one at a time
(table above), and M106, which changes the same file as M104 and M105,
took 21 once the cache held their objects. Run again one at a time with that cache
(``python3 tools/mutants/run.py --jobs 1 M102 M103 M104 M105``, load average
about 25), the four rows took 10, 10, 31 and 37 CPU seconds, with the same
verdicts. With these figures the 14 rows come to 656 CPU seconds, still above
the plan. M107 (148) and M112 (103) are the dearest rows.

On the unchanged RTL ``tf_eng_odd`` passes. ``python3 dv/run_tests.py
tf_eng_odd`` took 1 CPU second on the finished engine build at ``-O0``.

The table now holds 96 rows, 50 datapath and 46 control.

CI time
-------

The CI time was cut item by item. Each item below was measured on its own,
on the 8-core machine shared with other builds at a load of 15 to 30, with
the runners' own CPU figures (user and system). The whole runs are in the
README.

The newest items were measured with ``/usr/bin/time`` at a load of 15 to
21, without ccache unless stated. The builds that are compared ran at the same
time, each pinned to a core of its own, because the CPU time of one build
grows by up to a fifth with the load:

.. list-table::
   :header-rows: 1

   * - item
     - CPU seconds before
     - after
     - how measured
   * - engine testbench at ``-O1`` (``OPT_FAST``, was Verilator's ``-Os``)
     - 399, a build of 292 and 107 for the eight ``tf_eng*`` tests of ``dv/units/eng/tests.list``
     - 276, a build of 206 and 70 for the same tests
     - ``dv/units/eng/run_eng.py`` with ``tf_eng_limits`` into an empty build folder for each level, then every test on each build
   * - engine testbench at ``-O0`` (not adopted)
     - 399
     - 332, a build of 152 and 181 for the tests
     - same
   * - top-level testbench compile through an empty ccache (not adopted, ccache stays)
     - 89.1 without ccache
     - 90.5
     - the two precompiled headers and 17 of the 272 compiles of the build, each run once plain and once through ccache in turn
   * - ``dv/test_times.tsv``
     - 31 tests without an entry, so they counted as the longest
     - every test has an entry (the 31 took 1,793 together)
     - ``dv/run_tests.py -j 3`` with those tests

Verilator itself takes 156 CPU seconds and 2.0 GB of the top-level build, and
the C++ compile about 840 to 1,000, by the load. No other build of a run
reuses the top-level objects, so ccache only adds its own work there, but the
interleaved compiles show that this is under 2%. The engine testbench keeps
``OPT_SLOW=-O0``. A test that waits for another test to finish a shared unit
build keeps its runner slot meanwhile, which costs wall time but no CPU time
(``tf_eng_qpp_verdict`` waited 365 s for the engine build).

The items before those were measured the same way at a load of 12 to 40,
each with an empty ccache of its own:

.. list-table::
   :header-rows: 1

   * - item
     - CPU seconds before
     - after
     - how measured
   * - the eight ``tf_eng_short`` rows (M024, M027, M051, M062, M068, M113 to M115), with ``tf_eng_short`` run once on an unmodified copy first
     - 908 in the CI run of the tree before (one cold row alone 187, a second row 102 with the cache of the first)
     - 494, of which 154 for the unmodified run and 36 to 61 for each row
     - ``tools/mutants/run.py`` with the row ids and ``--jobs 3``
   * - the same rows without Verilator's precompiled header (not adopted)
     - 
     - 34 to 73 for each row, but 299 for the unmodified run, and 186 each for M073 and M074 of tf_ilv against 118 and 120
     - same
   * - the six ``tf_ilv_qpp_small`` and seven ``map_model`` rows with an unmodified run first (not adopted)
     - 343 and 396 in the CI run before
     - rows unchanged (M073 118, M074 123, map rows 50 to 82), plus 116 and 103 for the unmodified runs
     - same
   * - miter proof of M077 (ports read from the RTLIL, no JSON netlist)
     - 332
     - 295, 2.4 GB peak either way
     - ``/usr/bin/time tools/mutants/prove.py M077``
   * - top-level testbench build (unchanged, ``-O1``)
     - 
     - 1,134 through an empty ccache with two build jobs, 174 of them in Verilator
     - ``make test TESTS=dr_table_early TB_BUILD_JOBS=2``
   * - ``top_fairness_1000_long`` (unchanged)
     - 
     - 86% of the samples in the simulated design, 8% in NumPy for the job file, none to speak of in the testbench's logging
     - ``perf record`` over the first 100 s of the run

GCC writes a different precompiled header on every build, and Verilator
compiles every file of a testbench against it, so an object is found in
ccache only when the header of its build came from ccache too. When rows of
one testbench start together, each builds its own header and misses on every
file. The fast and the slow header of a row build are the same command at
``-O0``, so ccache keeps one of them and the first rows after a cold build
still miss on the fast files. The unmodified run of ``tf_eng_short`` stores
the header before the engine rows start.


.. list-table::
   :header-rows: 1

   * - item
     - CPU seconds before
     - after
     - how measured
   * - mutant rows M025, M030, M085 (``map_model``, ``tb_map`` at ``-O0``)
     - 142
     - 104
     - before in a whole ``make mutants`` at two jobs (1,955 CPU seconds), after with ``tools/mutants/run.py --jobs 2`` and the ccache of that run, which held no ``-O0`` objects of these testbenches
   * - mutant rows M035, M037, M038, M067 (tf_dmp at ``-O0``)
     - 131
     - 82
     - same
   * - mutant rows M003 to M006 (``dma_random_seed1``, watchdog cut from 400,000 to 60,000 cycles)
     - 112, of which M006 39
     - 79, of which M006 16
     - same


The first changes, measured the same way, were these:

.. list-table::
   :header-rows: 1

   * - item
     - CPU seconds before
     - after
     - how measured
   * - mutant rows of tf_ilv (M026, M029, M057, M059, M073, M074, M081)
     - M029, M057 and M059 about 1,400 in the whole tf_ilv testbench (whole run before the changes)
     - 353 for the seven rows
     - ``tools/mutants/run.py --jobs 2``, empty ccache
   * - mutant rows M007, M009, M011
     - each a build of the whole top at ``-O0`` and ``top_reg_reset`` (584, 400 and 189 on the radix-2 tree, not measured on this one)
     - 95 for the three rows, with ``qm_regs``
     - ``tools/mutants/run.py --jobs 2``, empty ccache
   * - mutant rows of the engine (M024, M027, M051, M062, M068)
     - not measured on this tree (``tf_eng``, M024 and M062 to its watchdog at 3,000,000 cycles)
     - 373 for the five rows, with ``tf_eng_short``
     - ``tools/mutants/run.py --jobs 2``, empty ccache
   * - mutant rows M014, M072
     - not measured (``rr_ci_seed1``, M014 to its watchdog at 2,000,000 cycles)
     - 80 for the two rows, with ``rr_short``
     - ``tools/mutants/run.py --jobs 2``, empty ccache
   * - M087 (new row)
     - 
     - 4 (proof)
     - ``tools/mutants/run.py M087``
   * - tf_ilv testbench build
     - 305 at ``-Os``
     - 64 at ``-O0``
     - ``/usr/bin/time`` around the build
   * - ``tf_ilv`` and its three short tests
     - 
     - 113 for the four tests with the build
     - ``make test TESTS='tf_ilv*'``
   * - ``qm_regs`` (new)
     - 
     - 43 with its build
     - ``make test TESTS=qm_regs``
   * - ``top_throughput``
     - 242 with 128 jobs (``dv/test_times.tsv``, older run)
     - 56 with 64 jobs
     - ``make test TESTS='top_throughput*'``
   * - ``top_throughput_pair_change``
     - 311 with 128 jobs (``dv/test_times.tsv``, older run)
     - 77 with 64 jobs
     - same run
   * - ``top_throughput_harq``
     - 246 with 128 jobs (``dv/test_times.tsv``, older run)
     - 111 with 64 jobs
     - same run
   * - ``top_throughput_export``
     - 780 with 128 jobs (whole run before the changes)
     - 232 with 64 jobs
     - same run
   * - top-level testbench build (``-O1``, ``OPT_SLOW=-O0``, unchanged)
     - 800 to 1,500 (whole run before the changes)
     - 546 without ccache, 704 through an empty ccache
     - ``make test TESTS=top_reg_reset``, then a run of ``make test``
   * - top-level testbench build at ``-O0`` (not adopted)
     - 
     - 418 without ccache
     - ``TF_TB_OPT_FAST=-O0 dv/tb/run.sh --build`` in a copy of the tree
   * - ``top_throughput`` on the ``-O0`` build
     - 56 on the ``-O1`` build
     - stopped unfinished after 363
     - ``dv/run_tests.py top_throughput`` in the same copy
   * - ``top_fairness_1000_long`` (1,000 jobs kept, watchdog cut from 20,000,000 to 2,000,000 cycles)
     - 706 (whole run before the changes)
     - 383, the same simulation
     - ``make test TESTS=top_fairness_1000_long``
   * - ``top_axi_chk_selftest`` (own small build)
     - 46 at ``-Os``
     - 30 at ``-O0``
     - ``/usr/bin/time`` around both builds, then ``make test TESTS=top_axi_chk_selftest``
   * - ``rr_short`` (new)
     - 
     - 47 with the tf_rr build
     - ``make test TESTS=rr_short``


The 17 rows that take new tests used 901 CPU seconds together. The
top-level testbench stays at ``-O1`` with ``OPT_SLOW=-O0``. Its build at ``-O0``
saves about 130 to 290 CPU seconds, but ``top_throughput`` alone then took
over 300 CPU seconds more, so the saving is gone within the first test. Every top-level test runs on the one shared build, except
``top_axi_chk_selftest``, which builds only the AXI checker and its self-test.
The throughput tests now run 64 jobs, and each
top-level watchdog that was changed is about three times the cycles of its
run.

Gate-level check
----------------

``make gate UNIT=tf_map`` simulates the MAP unit's netlist in Icarus
Verilog, outside CI. It needs ``FLOW_HOME`` for the ASAP7 cell models (the
``*RVT*.v`` files and ``empty.v`` of ``platforms/asap7/verilog/stdcell``).
``NETLIST`` names the netlist. By default the target takes the synthesized
netlist of ``make synth-unit UNIT=tf_map``. The layout of ``make pnr`` holds
tf_map with its ACS arrays, LLR stages and RAMs cut out (doc/timing.rst), so
its routed netlist is not a whole MAP unit.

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

A case passes only with no unknown control or data output and no mismatch.

The synthesized hold logic of the ACS and LLR flops combines each flop's
output with the data of the neighbouring slot (bit 0 of ``distance_s1`` of
state 5 in the beta ACS has the D input ``OA22(Q, a, b, c)``, for example),
and the cell models cannot see that an X there cancels. If the slots of the
idle segment of a short sub-block computed on metrics that were never
initialized, data outputs would turn X after stalls with the best-fit and
constant corrections, as they did in an earlier netlist. tf_map therefore
loads zeros into the branch registers of an idle cycle and restarts its ACS
recursion from a zero vector (doc/map.rst).

``dv/gate/hold_sat.py`` checks the hold logic on the netlist with the Yosys
SAT solver and the cell functions of the ASAP7 libraries. For the alpha ACS,
the beta ACS and the LLR stage it proves that the D input of every flop with
a Q pin equals Q while ``enable`` is low, for every value of the other flops
and inputs, and it requires the same claim to fail with ``enable`` high. The
13 flops with an asynchronous reset and an inverted output in the LLR stage
are not included, and neither are the flops of tf_map's own logic. On the
synthesized netlist of the layout run of the radix-2 unit of release 1.0 all
3,704 flops hold (512 in each ACS and 2,680 in the LLR stage), and the claim
fails with ``enable`` high in each module, so these flops hold through a
stall whatever the idle slot carries. For the radix-4 unit the script takes
both LLR stages (``u_llr_0`` and ``u_llr_1``). On the synthesized netlist of
``make synth-unit UNIT=tf_map`` all 7,032 flops hold (836 in each ACS and
2,680 in each LLR stage), and the claim fails with ``enable`` high in each of
the four modules.

The runs of the next table were made on the radix-2 unit of release 1.0,
with the routed netlist of ``make pnr UNIT=tf_map`` (``6_final.v``) and the
synthesized netlist of the same run (``1_2_yosys.v``), each passed as
``NETLIST``. The routed netlist has the clock tree and the repair buffers,
so with zero-delay cells a flop behind more buffer levels could sample the
new value of a flop behind fewer. No such race showed. The radix-4 unit is
laid out only in parts, and its runs on the synthesized netlist follow
below.

.. list-table::
   :header-rows: 1

   * - Case (code, correction, K)
     - Stall, interposed passes
     - Steps compared
     - Cycles
     - Routed netlist, mask 0x81
     - Synthesized netlist, mask 0x81
   * - LTE, best fit, 40
     - 20 %, yes
     - 120
     - 300
     - pass, 61 s
     - pass, 162 s
   * - CCSDS, constant, 48
     - 30 %, no
     - 144
     - 201
     - pass, 44 s
     - pass, 135 s
   * - LTE, max-log, 1,024
     - 10 %, yes
     - 3,072
     - 2,290
     - pass, 578 s
     - pass, 1,856 s

The wall times of the synthesized netlist were measured on a busier machine.

With all eight units of the radix-2 netlist (``GATE_ARGS="--mask 0xff
--max-k 48"``) the K = 40 and K = 48 cases pass as well, in 177 s and 166 s
with the routed netlist and in 329 s and 259 s with the synthesized one.

The radix-4 unit, with its branch inputs and window buffer in
tf_map_buffer, was checked on the synthesized netlist of ``make synth-unit
UNIT=tf_map``, which the target takes by default. The two masks
need their own builds, so each has its own ``GATE_OUT``:

.. code-block:: text

   make gate UNIT=tf_map GATE_ARGS="--mask 0xff --k 40,48" GATE_OUT=build/gate/tf_map_ff
   make gate UNIT=tf_map GATE_ARGS="--mask 0x81 --k 1024" GATE_OUT=build/gate/tf_map_81
   make gate UNIT=tf_map GATE_ARGS="--mask 0x81 --set odd --k 1032" GATE_OUT=build/gate/tf_map_81

.. list-table::
   :header-rows: 1

   * - Case (code, correction, K)
     - Stall, interposed passes
     - Units from the netlist
     - Steps compared
     - Cycles
     - Result, wall time, CPU time
   * - LTE, best fit, 40
     - 20 %, yes
     - all eight
     - 120
     - 240
     - pass, 153 s, 145 s
   * - CCSDS, constant, 48
     - 30 %, no
     - all eight
     - 144
     - 151
     - pass, 123 s, 111 s
   * - LTE, max-log, 1,024
     - 10 %, yes
     - 0 and 7
     - 3,072
     - 1,220
     - pass, 558 s, 397 s
   * - LTE, best fit, 1,032 (odd set)
     - 15 %, no
     - 0 and 7
     - 3,096
     - 426
     - pass, 139 s, 115 s
   * - CCSDS, constant, 1,032 (odd set)
     - 30 %, yes
     - 0 and 7
     - 3,096
     - 883
     - pass, 255 s, 213 s

No case had an unknown control or data output or a mismatch against the
model. The times are those that ``dv/gate/run_gate.py`` prints for each case
(vector generation and simulation) on a shared machine. The Icarus build
took about a minute for either mask, and the eight-unit build peaked at
8.0 GB, the two-unit one at 2.3 GB.

What the check does not cover:

* All eight units from the netlist at K = 1,024. Each netlist unit costs
  about 0.1 s of CPU time a cycle, so that case was run with two.
* The bound checker ``tf_map_chk`` looks at internal signals, so it cannot
  be bound to the netlist, and the Icarus build leaves it out for the RTL
  units as well. ``map_model`` in ``make test`` runs it on all eight RTL
  units.
* Timing. The cells have no delays and no SDF is read.
