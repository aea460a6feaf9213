Design review
=============

Each row below is a fault of the architecture, shown by a concrete failing
case, together with the fix in the design and the tests that cover it. The
cases were worked through the architecture before the RTL was written. The
rows of this first table belong to release 1.0, whose MAP units took one
trellis step per cycle, so their cycle counts are those of the radix-2 units
unless a row gives the radix-4 figure. They cover operations that meet on the
same state, full queues, errors and resets in mid-operation, and the budgets.
A test name is an entry of a ``tests.list`` file, which ``make test`` runs.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covering test
   * - DR-1
     - A HARQ retransmission is preempted, reset or aborted halfway through
       its fill. Half of the partition already holds old plus new values, and
       the reload adds nothing or adds twice.
     - data corruption
     - Separate HARQ input and output offsets, so a load never writes its own
       input and a reload is an exact repeat. The output is valid only after
       an OK or CRC_FAIL completion.
     - ``rr_ci_seed1`` to ``rr_ci_seed3`` (load end only after the HARQ
       write responses, abort and cancel mid-fill), ``top_decode_harq``,
       ``top_decode_abort``, ``dr_harq_preempt`` (a HARQ combine job
       preempted by a latency-class job in the middle of its fill, reloaded
       and bit-exact)
   * - DR-2
     - K = 1,024 with E = 6,168 (two laps). The partition receives H + lap 1
       while the engine decodes H + lap 1 + lap 2.
     - data corruption
     - The combined circle is written after the last lap, the order of the
       saturating adds is specified, and the completion waits for the HARQ
       write responses.
     - ``rr_ci_seed1`` (E over two laps, HARQ output against the model),
       ``top_decode_harq`` (K = 1,024, E = 6,168, store then combine)
   * - DR-3
     - A job aborts after 5 of 16 W beats of a burst. The slave waits for the
       other 11, and the writes of all queues stall.
     - hang of all tenants
     - AW is issued only when the whole burst sits in tf_dma's write buffer.
     - ``dma_stalled_writer``, ``top_decode_abort`` (reset while the output
       is written, other queues running)
   * - DR-4
     - rst_n falls with reads outstanding and the fabric is not reset. After
       the release, a new job of another queue takes the stale R beats.
     - isolation breach
     - rst_n is ARESETn of both AXI interfaces and the fabric resets with it.
       The register soft reset quiesces queue by queue before it clears the
       rest.
     - ``top_global_reset``, ``top_decode_global_reset``,
       ``top_soft_reset``, ``corner_rst_n_idle``, ``corner_rst_n_decode``,
       ``corner_soft_reset_idle``, ``corner_soft_reset_decode``
   * - DR-5
     - CCSDS K = 8,920 has 16 segments of 18 windows against a store of 280
       vectors, and K = 8,960 needs 8,964 input positions.
     - data corruption
     - 304 boundary vectors per decoder, and the tails are held in registers
       beside the input slot.
     - ``map_model`` and ``tf_eng_long`` (K = 8,920 and 8,960, both codes)
   * - DR-6
     - A HARQ write-back is checked, and then the hypervisor shrinks the
       window and hands the upper half to another queue. Later bursts land in
       the memory of the other tenant.
     - isolation breach
     - Window and partition registers accept writes only while the queue is
       disabled and idle, and otherwise answer SLVERR.
     - ``top_window_write_busy``, with the memory monitor on every top test
   * - DR-7
     - 16-state code with saturated inputs. alpha + gamma + beta spreads over
       4,095 LSB, so a wrapped compare picks the wrong maximum.
     - silent decode errors
     - The LLR stage takes alpha and beta relative to state 0 and works in
       15-bit signed arithmetic.
     - ``map_model`` (saturated 16-state inputs at 12 dB),
       ``map_model_stress`` (rail inputs with the largest candidate spreads,
       16-state code first), ``tf_eng_long``, and the assertion of the model
       on the 15-bit range
   * - DR-8
     - A charge of K H / 8 leaves out the fixed cost per half-iteration. A
       deficit reaches -29,595, a 15-bit counter wraps to a large credit, and
       the penalized tenant wins.
     - starvation
     - Charge H (K / 16 + C) (H (K / 8 + C) on the radix-2 units), clamp
       corrections, size the counter to the derived bounds, saturate and
       assert.
     - ``sch_mixed_seed1``, ``sch_mixed_seed5``, ``sch_mixed_seed7`` with
       the deficit bound assertion of ``tf_sch_chk``, and a bounded check of
       depth 23 in dv/formal/sch, run by ``make formal``
   * - DR-9
     - A lone weight-1 queue at -13,439 needs thousands of refill steps while
       slots are free, so throughput from one queue falls to about 75%.
     - idle engines
     - Refill 2^s rounds at once, with s found by parallel compares.
     - ``sch_fair``, ``dr_single_queue`` (engine utilization from one
       weight-1 queue, see below)
   * - DR-10
     - One queue streams demap jobs while the I/Q decode load of another
       queue waits for the demapper without bound.
     - starvation
     - One demapper arbiter. A waiting decode load wins at every chunk of at
       most 1,024 symbols.
     - ``dmp_job_basic`` (arbiter and demap job unit against a stand-in
       demapper and a competing load requester) with the load-first assertion
       of ``tf_dmp_arb_chk``, and ``codec_dr10`` at the top level (the
       symbol-input decode job beside a stream of long demap jobs completes
       within the bound of the interface specification)
   * - DR-11
     - Two latency-class jobs on busy engines preempt the preload of each
       other every few cycles.
     - livelock
     - A latency-class job is not preempted, the preload of an engine is
       preempted at most once per running job, and a returned job keeps its
       settings.
     - ``sch_mixed_seed1`` (preemptions at unit level), ``tf_eng`` (cancel
       cases), ``top_latency``, ``dr_latency_pair`` and
       ``dr_latency_pair_s2`` (two latency queues against busy engines, each
       preemption seen at the ports of tf_sch and charged to the job running
       on its engine, at most one per running job)
   * - DR-12
     - Back-to-back early-terminated CCSDS table jobs run about 5,800 cycles,
       while a serial table build takes 8,920, so the engine idles a third of
       the time.
     - inefficiency
     - Tagged table sets with reuse, and pi^-1 built at up to eight entries
       per cycle.
     - ``tf_ilv`` (reuse and invalidation), ``top_decode_table``,
       ``dr_table_early`` (every output against the model, all checkers
       bound), ``dr_table_early_utilization`` (the same run, engine
       utilization against two points below the bound that counts every read
       beat, see below) and ``dr_table_early_qpp`` (the same jobs with QPP).
       The plan bounded DR-12 by the input beats alone (78.6%). That was an
       error of the plan, because the 558 table beats of each job share the
       one read channel. With them the bound is 67.3% and the target 65.3%.
   * - DR-13
     - A K = 6,144 QPP job with a pair that passes the field checks but is not
       a permutation (f1 = 3) writes only part of the result buffer. The rest
       still holds the decisions of the previous tenant, which tf_out then
       writes into the window of the new tenant.
     - isolation breach
     - The engine checks the pair while it builds the QPP table in
       half-iteration 1 and ends the job at the barrier of that
       half-iteration with TABLE and no output, before any early-termination
       stop. Rate recovery checks the pair with ``tf_qpp_check`` at the
       start of the load and writes no HARQ output for a pair that is not a
       permutation. The HARQ output of a table-mode job waits for the table
       verdict of the engine (``eng_table_known``, ``eng_table_ok``) and is
       not written for a table that fails.
     - ``tf_eng`` and ``tf_eng_long`` (invalid pair, status TABLE, no
       result, and in ``tf_eng`` the table verdicts against the model),
       ``tf_eng_qpp_verdict`` (the same with the CRC passing in
       half-iteration 1), ``tf_ilv``,
       ``tf_qpp_check`` (verdicts against generated permutations, among
       them the pair above at K = 6,144 with f1 = 3 and f2 = 0),
       ``rr_ci_seed1`` (no HARQ write for a bad pair), ``top_decode_bad_qpp``,
       ``top_decode_bad_table`` (tables with a repeat or an entry of K or more
       and HARQ output, none written)
   * - DR-14
     - Queue 3 loads table T1 at X on engine 0, software rewrites X and forces
       a load on engine 1, and a later reuse job on engine 0 still matches
       the old tag.
     - wrong results
     - A dispatched job with reuse clear invalidates matching tags in all
       engines, and a queue reset invalidates all tags of the queue.
     - ``tf_ilv`` (invalidation by tag and by queue), ``top_decode_table``
       (reuse of an unchanged table), ``dr_table_rewrite`` (the case above
       at the top level)
   * - DR-15
     - Software reads DESC_HEAD before a queue reset, the block fetches two
       more descriptors before the reset lands, and the reset clears the
       pointers. Software reposts a descriptor that already ran.
     - duplicate execution
     - DESC_HEAD and CPL_TAIL keep their final values after the reset until
       the queue is enabled again, and records carry a phase bit.
     - ``top_drain_and_reset``
   * - DR-16
     - A weight-1 tenant posts one job at a time. Its negative deficit is
       cleared whenever it runs empty. The charge is not repaid, and the
       tenant gets more than twice its share.
     - unfairness
     - Only a positive deficit is cleared when a queue has no work, and a
       negative one is repaid by later refills.
     - ``sch_dr16``
   * - DR-17
     - K = 1,024, rate 1/3, six iterations. Each sub-block is two segments
       of 64 steps cut into windows of 32, so the block has 15 stored alpha
       and 31 stored beta boundaries. The bit-true decoder needs 0.189 dB
       more than full-block floating-point Log-MAP to reach FER 1e-2, against
       0.1 dB allowed, and longer windows in the first iteration alone do not
       help.
     - requirement missed
     - A sub-block of at most 128 steps is one segment with windows of 64
       steps, so the block keeps 7 alpha and 15 beta boundaries. The MAP
       unit idles in the phases of the missing segment. On the radix-2 units
       this made a half-iteration at K = 1,024 take 407 cycles instead of
       215, and the radix-4 unit takes 215 (doc/map.rst). Longer blocks keep
       their schedule.
     - ``map_model`` and ``map_model_sweep`` (K = 40 to 1,024 in one segment,
       bit-exact), ``tf_eng``. With sub-blocks of up to 64 steps taken as
       one segment in the RTL, the K = 1,024 case of ``map_model`` fails
       and its K = 40 and 48 cases pass. The gap (0.064 dB) is measured by
       ``make accuracy``, which is not part of CI.
   * - DR-18
     - A queue with an iteration cap of 15 posts K = 1,024 jobs. On the
       radix-2 units, with C = 96, a job is charged ``H (K / 8 + C)`` =
       30 x 224 = 6,720 cycles but runs 30 x 417 = 12,510 (single-segment
       schedule), so the completion correction of
       5,790 is clipped at CORRECTION_CLAMP (4,096) and the queue gets about
       1,700 cycles per job for free.
     - unfairness
     - A decode job of K up to 1,024 is charged ``H (K / 8 + C)`` and a
       longer one ``H (K / 16 + C)`` (``H (K / 4 + C)`` and
       ``H (K / 8 + C)`` on the radix-2 units). With C at its reset value
       of 65 a half-iteration is charged between 33 cycles too little
       (K = 504) and 26 too much (K = 48), so a job that runs to a cap of 15
       is corrected by at most 990 cycles, or 1,335 when it is paced
       (scheduler note, Deficits).
     - ``sch_dr18`` (K = 1,024 at cap 15 beside K = 6,144 at cap 6, engines
       at the cycles of the decoder schedule): shares within 5% and no
       correction at the clamp, and the rule against the cycle formula for
       every K and cap. With K = 1,024 charged by the rule of longer blocks
       in the RTL, ``sch_dr18`` fails at its first charge (3,870 cycles
       against 5,790).
   * - DR-19
     - Drain of K = 6,144 (R = 193, ND = 28) from the word-wide soft buffer.
       The tile loader keeps the turn that starts at q0 = 3 for every row
       group, so slot 0 gets row group a + 1 only after slot 3. Slot 3 is
       freed when the drain takes row 8a + 7 of columns 24 to 31, one cycle
       before the drain needs row 8a + 8 of columns 0 to 7 from slot 0, which
       then holds it three cycles late. The drain loses 3 cycles at each of
       24 row-group boundaries and takes 843 cycles instead of 771 (105
       cycles lost at K = 8,960). Every K with ND of 12, 20 or 28, three in
       four, loses 3 (ceil(R / 8) - 1) cycles. Back-to-back format 1 jobs
       at K = 6,144 (769 fill windows) become bound by the drain.
     - rate loss
     - The loader loads row group 0 in the turn q0, q0 + 1 and so on, and
       each later row group in slot order 0 to 3, which is the order in which
       the drain frees the slots. With the other timings of the drain
       unchanged, this keeps one word per cycle from the first word to the
       tail for any K from 40 to 8,960.
     - ``rr_place_seed1`` and ``rr_place_seed2``. tf_rr_tb requires the
       tail 8 ceil(M / 8) + 6 cycles after
       the drain's start (8 ceil(M / 8) + 3 on the load path) with
       ``load_ready`` held high, on the ``rr_place.txt`` cases at K = 6,136,
       6,128, 6,120 and 6,144 (ND = 4, 12, 20 and 28), K = 40 and K = 8,960,
       and ``tf_rr_drain_chk`` asserts that once the first word has gone the
       aligner does not wait for a group while the FIFO has room. With the
       loader kept in the turn from q0, that assertion fails in
       ``rr_place_seed1``.

Radix-4 MAP units
-----------------

The plan for MAP units that take two trellis steps per cycle got the same
review before its RTL was written. Its findings are below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covering test
   * - DR-R4-1
     - QPP at K = 8,920 (M = 1,115, f1 = 1,003, f2 = 6,690) or K = 1,032
       (M = 129, f1 = 905, f2 = 774). With M odd, pi(t) mod M and
       pi(t + 1) mod M have the same parity in most pairs, so both reads of
       a pair fall on one single-port half-bank and the write FIFOs get two
       entries in a cycle. Every K of 8 modulo 16 is exposed.
     - silent wrong extrinsics
     - An interleaved QPP half-iteration with odd M is paced: tf_ilv stalls
       the units in every other cycle and reads the second step of each
       pair in the stalled cycle. The cycle formula and the charge count it.
     - ``top_decode_qpp_odd`` (QPP at K = 1,032 and 8,920, bit-exact),
       ``tf_eng_cycles`` (paced cases at K = 1,032 and 8,920), ``tf_ilv``
       (paced reads), and the tf_ilv_chk assertions that every read finds
       its half-bank enabled at its address (``a_half_bank_read``) and that
       no write FIFO takes two entries in a cycle of an unpaced QPP
       half-iteration (``a_qpp_one_entry_per_cycle``), bound in every
       simulation with tf_ilv
   * - DR-R4-2
     - A QPP job whose (K, f1, f2) differs from the previous job of its
       engine. Built at one entry per cycle, the position table is ready
       M + 5 cycles after half-iteration 1 starts (773 at K = 6,144), but a
       radix-4 half-iteration 1 ends after about 460, so the units wait
       about 313 cycles.
     - throughput loss on mixed traffic
     - The position table is built at two entries per cycle, by two
       recursions for even and odd t.
     - ``top_throughput_pair_change`` (a new pair on every job, with
       ``+forbid_table_wait`` failing the run if the units ever wait for the
       table), ``tf_ilv`` (pair changes between half-iterations, same
       plusarg). A table-wait cycle forced into tf_ilv_chk stops a run with
       ``+forbid_table_wait`` at the assertion ``a_no_table_wait``.
   * - DR-R4-3
     - Four additions, the level-1 compare and its correction in one loop
       stage repeat the whole two-cycle radix-2 step in one cycle, about
       2.0 ns in synthesis and 2.6 ns after layout against 2,604 ps.
     - 384 MHz missed
     - The two loop stages are balanced: level-1 differences are
       three-operand sums beside the candidate additions, the level-1
       correction moves to stage 2, and the init vector is registered.
     - ``make synth-unit UNIT=tf_map_acs`` and a layout of the loop with
       the earlier per-unit configuration, not yet run again as the row
       ``tf_map_acs_alpha`` of ``make pnr`` (doc/timing.rst)
   * - DR-R4-4
     - Eight MAP units at 2.5 times their radix-2 area take 113,000 of the
       135,000 um^2 that 1.6 times the engine would allow, while the split
       memories add about 80 macros and the 16-lane write network about
       29,000 flops.
     - budget that cannot be met
     - The engine budget is 1.75 times the radix-2 engine (396,000 um^2) and
       tf_map 2.5 times (23,600 um^2), both from synthesis.
     - ``make synth-unit UNIT=tf_map`` (16,798.0 um^2) and ``make synth``
       (332,337.5 um^2 per engine in the whole-design run, doc/timing.rst)
   * - DR-R4-5
     - At K = 6,144 the estimate is about 1,657 Mb/s over the 128-job test
       against 1,600, a margin of 3.5%. A pair change on every job, HARQ
       combining and LLR export fall below it.
     - target at risk
     - No change to the target. The other three cases are outside the
       required conditions. The pair change is reported, and LLR export and
       HARQ combining got targets of their own after DR-R4-7 and DR-R4-8.
     - ``top_throughput`` (target), ``top_throughput_pair_change``
       (reported), ``top_throughput_export`` and ``top_throughput_harq``
       (targets)

Review of the radix-4 tree
--------------------------

The radix-4 RTL and its tests were then read and run in review, again to
break them. The datapath and the 16-lane write network held. These faults
were found and fixed before the release.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covering test
   * - DR-R4-6
     - A block soft reset with ten decode jobs running. A STATUS read taken
       while the queues abort is answered after the unit reset has cleared
       the read pipeline, so it returns busy = 0, and busy also stayed 1 for
       four cycles after the units had left reset. Software that polls for 0
       writes DRR_QUANTUM too early and gets SLVERR.
     - no driver can tell the end of the reset from its start
     - The AXI4-Lite slave closes to new transfers once the queues are idle,
       the unit reset is pulsed only when the slave holds no transfer, and
       busy ends in the first cycle out of reset. The specification now
       says that a read is never answered with 0 because of the reset.
     - ``corner_soft_reset_decode``, ``corner_soft_reset_status`` (STATUS
       reads around the assertion and in the first cycle after the release),
       the soft reset assertions of ``tf_qm_chk``
   * - DR-R4-7
     - LLR export on every job of the 128-job throughput run. tf_out reads
       eight LLRs a cycle from one engine at a time and writes one or two
       beats per sub-block and window, while the engine waits for its result
       buffer: 413.8 Mb/s against 1,696.5 without export.
     - the radix-4 rate lost with export, which iterative demapping needs
     - tf_out reads both half-banks (16 LLRs a cycle) into a ring of rows,
       writes tiles of 8 or 9 beats per sub-block with several writes
       outstanding, and releases the engine when its reads are done. The
       cycles that an engine waits for a release are counted to the job
       that held it (doc/engine.rst).
     - ``top_throughput_export`` (target 1,600 Mb/s),
       ``top_fairness_200_export``, ``top_export_errors``,
       ``top_export_queue_reset``, ``top_decode_export_random``, ``out_perf``
   * - DR-R4-8
     - HARQ combining on every job of the 128-job throughput run: 875.5
       Mb/s. E = 18,444 equals the usable positions, so the margin rule sent
       every job through a HARQ output lap of its own, which the next job's
       reads waited for.
     - throughput loss with HARQ
     - The HARQ output streams from the fill lap whenever no add comes back
       to the k0 window, and stream 0 windows take 32 rows, so a lap is read
       bound (doc/rate_recovery.rst).
     - ``top_throughput_harq`` (target 1,400 Mb/s), ``cb_stream_over`` and
       ``cb_stream_edge`` of ``rr_ci_seed1``, ``top_decode_harq``,
       ``dr_harq_preempt``
   * - DR-R4-9
     - ``bash .ci/run`` on an idle 8-core machine used about 18,500 CPU
       seconds, over two hours on a 2-core machine, where CI stops at 120
       minutes.
     - no change could land
     - Mutant rows name the shortest unit test that kills them, with
       watchdogs sized to it, and build at ``-O0``. No row builds the whole
       top. The throughput runs take 64 jobs.
     - ``bash .ci/run`` timed with ``taskset -c 0,1`` (README, CI time)

Utilization figures
-------------------

DR-9 and DR-12 are about engines left idle, and their tests measure engine
utilization. It is the sum of the engine cycles of all completed jobs (the
cycles field of the records) over four times the cycles from the first
doorbell to the last write response. The bound below is what four engines can
reach when nothing but the single load path holds them back. The tests
compute it with the mean engine cycles of their own jobs as T and require the
measured utilization to stay within two points of it. The two points cover
the descriptor fetch, the dispatch, the output of the last job, and the tail
run and hand-over between two jobs of an engine (17 cycles at K = 6,144).

We take the costs from the design notes:

* Fill. tf_rr fills one buffer at a time, one window per cycle, and a lap of
  a block of R = ceil((K + 4) / 32) rows is 32 ceil(R / 32) + 32 ceil(R / 16)
  windows (rate recovery note, Throughput). The first read beat arrives 100
  cycles after the request at the fixed latency of the memory model, so a
  fill holds the load path for at least
  F = 32 ceil(R / 32) + 32 ceil(R / 16) + 100 cycles. The setup of about
  12 cycles and the tail of the pipeline are left out, which only raises the
  bound.
* Read beats. The read channel carries one beat per cycle, and the input
  beats of a job (ceil(E / 32)) and, in table mode, its table beats
  (ceil(K / 16)) all pass over it. When these P beats take longer than F,
  the fill holds the load path for P cycles instead, so the formula below
  uses the larger of F and P.
* Drain. D = 8 ceil(M / 8) + 3 cycles into the slot (M = K / 8), overlapped
  with the next fill. That is one load word per cycle, plus the two cycles in
  which the corner-turn tile takes its first row group (rate recovery note,
  Drain).
* Engine. A job counts T cycles. A job stopped by its CRC also holds the
  engine for the rest of the speculative half-iteration,
  S = H - (ceil(K / 16) + 3) cycles. Here H = W n0 + 2 ceil(L0 / 2) + 23 + 10
  is a half-iteration from one start to the next, and a paced one takes
  twice the MAP run plus 10 (engine and MAP notes). ceil(K / 16) + 3 is the
  delay of the verdict after the barrier. A job that runs to its cap has
  S = 0.

With N jobs the fourth engine starts after four fills and one drain, and each
engine then runs N / 4 jobs, all but its last followed by S. The fills of all
N jobs must also fit before the last one decodes. The run therefore lasts at
least ``max(4 F + D + N (T + S) / 4 - S, N F + D + T)`` cycles, and the bound
is ``N T / (4 run)``.

The tests take T from their own jobs. For DR-9 the engine note gives
T = 5,386 (``tf_eng``), and with F = 740 and D = 771 the shortest run is
46,819 cycles, which gives a bound of 92.0% (target 90.0%).
``dr_single_queue`` measures 90.5%. For DR-12 (F = 964, D = 1,123) the
speculative half-iteration S is 62 cycles (623 - 561), or 675 after a paced
one with QPP. A table job reads P = 837 + 558 = 1,395 beats, so the bound is
67.3% and the target 65.3%, which ``dr_table_early_utilization`` checks.
The plan left the table beats out and gave 78.6%, a bound that no order of
the reads can reach. The same jobs with QPP read only their 837 input beats,
so F holds, and they measure 80.3% against a bound of 81.9%. The measured
figures are those of seed 1 in README.md.

The table gives the same derivation for the radix-2 engines of release 1.0,
whose fills had 16-row stream 0 windows. The two sections after it describe
the runs on those engines.

.. list-table::
   :header-rows: 1

   * -
     - DR-9 (``dr_single_queue``)
     - DR-12 (``dr_table_early``, ``dr_table_early_qpp``)
   * - jobs N, block size K
     - 32, 6,144
     - 16, 8,920
   * - rows R, fill F
     - 193, 932
     - 279, 1,252
   * - drain D
     - 771
     - 1,123
   * - engine cycles T
     - 10,378
     - 8,562 (mean of seed 1)
   * - speculative S
     - 0
     - 652 (H = 1,213, verdict after 561)
   * - shortest run
     - 87,523
     - 42,335
   * - bound, target
     - 94.9%, 92.9%
     - 80.9%, 78.9%

Single queue (DR-9)
~~~~~~~~~~~~~~~~~~~

``dr_single_queue`` runs 32 jobs of K = 6,144 at six iterations from one
queue of weight 1, with T from the engine note (12 half-iterations in
``tf_eng``). One refill always makes a lone queue positive (see the scheduler
note), and the scheduler adds nothing that the preload does not hide.
``dr_single_queue`` measured 94.2%. With the refill of one round per step
that DR-9 describes, the figure would have been about 75%.

Early-terminated table jobs (DR-12)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dr_table_early`` runs 16 CCSDS K = 8,920 table jobs, each with its own
table and reuse clear, that stop early by CRC and stability. A table is
loaded in the free set while the other slot decodes. A serial table build of
8,920 cycles per job would give about 47%. The bound leaves out the table
reads (558 beats per job), which share the read channel with the fills.
``dr_table_early`` measured 78.3%, below its target of 78.9%.

The loss is in the start-up, where the four engines wait for their first
loads. The job events of the engines in the seed 1 run, logged outside the
testbench, show it. At the 100-cycle read latency of the test a loader keeps
at most 32 beats in flight, so a table takes about 2,380 cycles (0.26 beats
per cycle), and its reads slow the fills that run beside it. tf_rr then takes
a new job about every 1,490 cycles instead of every 1,280 with QPP, and
engine 3 starts its first job 7,014 cycles after the first job is taken
instead of 6,249. After that the engines stay busy except for the
speculative half-iterations, and engine 3 ends last. In each job the table is
ready before the load end of its slot, so the engines wait for the fills and
not for the tables.

The test also bounds the run by the work of the busiest engine (the cycles of
its jobs, S after all but its last job, one fill and one drain), which it
finds from the engine numbers of the table reads. ``dr_table_early_qpp`` runs
the same jobs with the QPP interleaver and the same formula, which separates
the cost of the tables from that of the load path. It measured 80.6%.

Three changes to the table reads were built and measured with
``dr_table_early``. All three made it worse, and none of them is in the
design.

.. list-table::
   :header-rows: 1

   * - table reads
     - ``dr_table_early``
   * - as designed, loader credit of 32 beats
     - 78.3%
   * - loader credit of 64 beats, with a 64-beat read buffer in tf_dma
     - 77.8%
   * - held while the load path has a burst waiting and fewer than 32 beats
       in its read buffer
     - 74.1%
   * - held while 96 or more read beats are outstanding
     - 72.6%

The larger credit makes the table reads faster, and they take more of the
read channel from the fills. In the two holding schemes, a table burst was
held back only while an engine waited for its input (it held a job and had
started none). The table clients went in the order their loads started, and
a burst was let through after 512 cycles of waiting. A log of the read
channel in both runs, taken outside the testbench, shows why they lose. The
first read beats of a table and of the fill of its job come within a few
cycles of each other, and a loader with its 32-beat credit reads at most
about 0.26 beats per cycle at the 100-cycle latency. A table therefore needs
about 2,150 cycles against about 2,400 from the start of its fill to the load
end, and has almost no slack. Held back, the first table took about 4,000
cycles while the fills sped up to 1,150 to 1,250 cycles each, and the engines
waited for the tables instead of the fills.

By a count of read channel beats, reads that let the fills go first, with
each table still finished before the load end of its own job, would start
engine 3 about 600 cycles earlier. That is more than the 323 cycles the
target needs. The count assumes that the tables can take whatever the fills
leave of the channel, which holds only if the tables can read faster than the
credit of one loader allows when the channel is free. The remaining candidate
is therefore a deferral together with a larger loader credit (64 beats, with
64-beat table buffers in tf_dma). It has not been built.

Early-terminated table jobs on the radix-4 engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the radix-4 engine the table jobs decode in T = 4,739 cycles on average,
and the engines now wait for the load path. The testbench monitor
``tf_tb_load_mon`` was used on ``dr_table_early`` and ``dr_table_early_qpp``
(seed 1, ``+load_trace``, see the verification note). It puts each engine
cycle of the span of the utilization figure into one state, shown here in
points of four times the span. The cycles with no job are split by the
dispatch and end cycles of the job lines.

.. list-table::
   :header-rows: 1

   * - engine state
     - ``dr_table_early``
     - ``dr_table_early_qpp``
   * - decoding (the utilization)
     - 63.2
     - 80.4
   * - speculative half-iteration
     - 1.7
     - 3.4
   * - tail vectors and start
     - 0.2
     - 0.2
   * - next job in its fill
     - 4.9
     - 3.3
   * - next job in its drain into the slot
     - 14.1
     - 3.4
   * - next job loaded, table not ready
     - 0.0
     - 0.0
   * - no job, before the first dispatch
     - 7.4
     - 5.2
   * - no job, after the last job
     - 8.5
     - 4.0

tf_sch dispatches a job when tf_rr takes its command, so no job waits for the
fill side in a slot. The 16 fills of the table run follow each other without
a gap and take 1,475 cycles each on average (1,130 with QPP, where fill n + 2
waits for the drain of job n). Each table load takes about 2,400 cycles and
runs beside the fills, and 8,712 of the 8,928 table beats arrive during a
fill, about 550 per fill. In the fills the read channel carries a beat in 94%
of the cycles. The four engines together get a job every 1,475 cycles but
could decode one every 1,220 (T plus the speculative half-iteration and the
tail, over four engines), so each engine waits about 1,030 cycles before
each of its jobs. Whether the monitor counts that wait as fill or drain only
depends on where the next job is at the time. The table is ready 150 to 280
cycles before the load end in 15 jobs and 24 cycles after it in the first,
so the engines do not wait for the table loads to finish. The tables cost
only their share of the read channel.

By the formula above, the 15.4 points between the bound and the measurement
split as follows.

.. list-table::
   :header-rows: 1

   * - cause
     - points
   * - jobs leave tf_rr one per drain (1,130 cycles), not one per F = 964,
       which gives a bound of 76.5%
     - 2.1
   * - table beats on the read channel, fills of 1,475 cycles, so the run is
       N P + D + T = 29,462 cycles (64.3%)
     - 12.2
   * - first doorbell to the first dispatch (127 cycles), speculative
       half-iteration and output after the last job (424 cycles)
     - 1.1

A job needs 837 input beats and 558 table beats, and the read channel carries
one beat per cycle, so the fills of 16 jobs take at least 22,320 cycles. With
P = 1,395 the formula gives 67.3%. Even if the last job started right after
the last of all 22,320 beats, the run would take about 27,700 cycles (68.5%),
so no order or priority of the table and fill reads can reach the plan's
target of 76.6%. The channel was idle in 1,482 cycles of the fills, about 92 per fill.
We expect most of them to be the round trip of the first input reads of each
fill, but the monitor does not place them within the fill. Input reads of the
next job issued before the fill side goes idle could recover them, and with
all of them the run would reach 66.5%.

Two changes to the table reads were then built and measured with
``dr_table_early`` (seed 1, ``+load_trace``). Neither is in the design.

.. list-table::
   :header-rows: 1

   * - table reads
     - ``dr_table_early``
   * - as designed, loader credit of 32 beats
     - 63.2%
   * - loader credit of 64 beats in requests that end at 16-beat boundaries
       (32 until the first beat), with 64-beat table buffers in tf_dma
     - 61.2%
   * - the same, and tf_dma holds back the newest table load while the load
       path has a burst waiting and another table load is open
     - 61.2%

With the larger credit a table is read at the loader's own rate of one beat
per two cycles and ends within the fill of its job, all 558 beats of it. The
fills then take about 1,520 cycles instead of 1,475, and the read channel is
idle in about 123 cycles of each fill instead of 90. When the last load beats
of a fill have arrived, no table read is in flight to cover the round trip of
the next fill. The hold of the second change never applied, because the table
of the previous job had always ended before the next fill began, and its trace
matches the first cycle for cycle. In both runs tf_sch also placed the jobs
differently (jobs 10 and 11 on engine 3, 12 and 15 on engine 0), and the last
job waited 297 cycles after its load end for its engine.

The 64-beat buffers would cost little area in ASAP7. By the macro table of
the RAM wrappers, 64 x 257 bits go onto five 64 x 64 two-port macros
(1,980 um^2 with their halos) instead of six 32 x 46 ones (1,260 um^2), about
2,900 um^2 more for the four table clients with four macros fewer, and the
pointers and counts grow by a bit each. This was worked out from the table,
not synthesized.

The traces show that a table read still in flight at the end of a fill is
what fills the gap, and the 32-beat credit gives that by spreading each table
over about 2,400 cycles. A candidate that was not built lets the table of the
job being filled wait until that fill ends, so that it runs across the round
trip of the next fill and the table of the last job overlaps its drain. The
read arbiter would need to know which job the load path is filling, which
tf_dma does not see today.

The target of 65.3% therefore stays missed at 63.2%, the best figure of the
design as built, and README.md lists it with the known issues.

Corner cases
------------

These top-level tests check requirement corners against the model, bit-exact.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``corner_bank_conflict``
     - a table that sends the eight units of every step to one bank in both
       decoders (``pi(jM + t) = 8 t + j``), K = 1,000 to 6,144, both codes
   * - ``corner_crc_first``
     - CRC early termination that passes in half-iteration 1
   * - ``corner_harq_saturation``
     - HARQ inputs of +127 and -128 with saturated channel LLRs, so the
       combined sums clip at both ends, with and without repetition
   * - ``corner_window_edge``
     - input, output, LLR export, table and HARQ output that end exactly at
       the window or partition limit (OK), and one beat past it (WINDOW or
       HARQ, nothing written outside)
   * - ``corner_queue_reset_mid``
     - a queue reset of a K = 6,144 job 2,000 to 4,000 cycles after its input
       was read, while three other queues decode on the other engines
   * - ``corner_table_abort``
     - a queue reset as a K = 8,960 table load starts. The testbench flags
       any table burst of the queue issued more than four cycles after the
       reset write.
   * - ``corner_rst_n_*``, ``corner_soft_reset_*``, ``corner_queue_reset_*``
     - each reset alone (``_idle``) and in the middle of ten long jobs of five
       queues on the four engines (``_decode``), with a register access and a
       doorbell offered in the first cycle after ``rst_n`` rises or taken as
       the first writes after a soft or queue reset ends, then jobs decoded
       against the model
   * - ``map_corner_x1_x2``
     - MAP-unit inputs steered so that max* sees differences of 22 (x1) and
       58 (x2) with the best-fit correction, with a cover point on each
       tf_maxstar (``tf_maxstar_chk``) that must be hit

All top-level tests also check two reset rules. No ready or valid output of
the block is high while ``rst_n`` is low or in the two cycles after it rises,
and no table burst of a queue starts more than four cycles after a queue or
soft reset was written, until the queue is enabled again. The random decode
tests run with 20% backpressure on all five channels of the memory model,
which also holds AWREADY low for up to 16 cycles at a time while it keeps
taking W beats.

