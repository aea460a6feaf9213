Design review
=============

The architecture was reviewed before any RTL was written, by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the budgets. Each row below is a fault that
the review could show with a failing case, the fix now in the design, and the
test that covers it. A test name refers to an entry of a ``tests.list`` file,
so ``make test`` runs it. "No test yet" means that the fix is specified but no
test exercises it today, and the README's known-issues list carries the gap.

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
     - ``rr_ci_seed1`` to ``rr_ci_seed3`` (load end only after the HARQ write responses, abort and cancel mid-fill), ``top_decode_harq``, ``top_decode_abort``. Preemption of a HARQ job mid-fill has no test yet.
   * - DR-2
     - K = 1,024 with E = 6,168 (two laps). The partition receives H + lap 1
       while the engine decodes H + lap 1 + lap 2.
     - data corruption
     - The combined circle is written after the last lap, the order of the
       saturating adds is specified, and the completion waits for the HARQ
       write responses.
     - ``rr_ci_seed1`` (E over two laps, HARQ output against the model), ``top_decode_harq`` (K = 1,024, E = 6,168, store then combine)
   * - DR-3
     - A job aborts after 5 of 16 W beats of a burst. The slave waits for the
       other 11 and every queue's writes stall.
     - hang of all tenants
     - AW is issued only when the whole burst sits in tf_dma's write buffer.
     - ``dma_stalled_writer``, ``top_decode_abort`` (reset while the output is written, other queues running)
   * - DR-4
     - rst_n falls with reads outstanding and the fabric is not reset. After
       the release, a new job of another queue takes the stale R beats.
     - isolation breach
     - rst_n is ARESETn of both AXI interfaces and the fabric resets with it.
       The register soft reset quiesces queue by queue before it clears the
       rest.
     - ``top_global_reset``, ``top_decode_global_reset``, ``top_soft_reset``
   * - DR-5
     - CCSDS K = 8,920 has 16 segments of 18 windows against a store of 280
       vectors, and K = 8,960 needs 8,964 input positions.
     - data corruption
     - 304 boundary vectors per decoder, and the tails are held in registers
       beside the input slot.
     - ``map_model`` and ``tf_eng_long`` (K = 8,920 and 8,960, both codes)
   * - DR-6
     - A HARQ write-back is checked, then the hypervisor shrinks the window and
       hands the upper half to another queue. Later bursts land in the other
       tenant's memory.
     - isolation breach
     - Window and partition registers accept writes only while the queue is
       disabled and idle, else SLVERR.
     - ``top_window_write_busy``, with the memory monitor on every top test
   * - DR-7
     - 16-state code with saturated inputs. alpha + gamma + beta spreads over
       4,095 LSB, so a wrapped compare picks the wrong maximum.
     - silent decode errors
     - The LLR stage takes alpha and beta relative to state 0 and works in
       15-bit signed arithmetic.
     - ``map_model`` (saturated 16-state inputs at 12 dB), ``tf_eng_long``, and the model's assertion on the 15-bit range
   * - DR-8
     - A charge of K H / 8 leaves out the fixed cost per half-iteration. A
       deficit reaches -29,595, a 15-bit counter wraps to a large credit, and
       the penalized tenant wins.
     - starvation
     - Charge H (K / 8 + C), clamp corrections, size the counter to the
       derived bounds, saturate and assert.
     - ``sch_mixed_seed1``, ``sch_mixed_seed5``, ``sch_mixed_seed7`` with the deficit bound assertion of ``tf_sch_chk``; a bounded check of depth 23 in dv/formal/sch, run by hand and not in ``make test``
   * - DR-9
     - A lone weight-1 queue at -13,439 needs thousands of refill steps while
       slots are free, so throughput from one queue falls to about 75%.
     - idle engines
     - Refill 2^s rounds at once, with s found by parallel compares.
     - ``sch_fair``; the throughput test from a single weight-1 queue has no test yet
   * - DR-10
     - One queue streams demap jobs while another's I/Q decode load waits for
       the demapper without bound.
     - starvation
     - One demapper arbiter. A waiting decode load wins at every chunk of at
       most 1,024 symbols.
     - ``dmp_job_basic`` (arbiter and demap job unit against a stand-in
       demapper and a competing load requester) with the load-first assertion
       of ``tf_dmp_arb_chk``; no top-level test yet
   * - DR-11
     - Two latency-class jobs on busy engines preempt each other's preload
       every few cycles.
     - livelock
     - A latency-class job is never preempted, an engine's preload at most
       once per running job, and a returned job keeps its settings.
     - ``sch_mixed_seed1`` (preemptions at unit level), ``tf_eng`` (cancel cases), ``top_latency``. Two latency queues against busy engines have no test yet.
   * - DR-12
     - Back-to-back early-terminated CCSDS table jobs run about 5,800 cycles,
       while a serial table build takes 8,920, so the engine idles a third of
       the time.
     - inefficiency
     - Tagged table sets with reuse, and pi^-1 built at up to eight entries
       per cycle.
     - ``tf_ilv`` (reuse and invalidation), ``top_decode_table``; engine utilization with early-terminated table jobs is not measured yet
   * - DR-13
     - A K = 6,144 QPP job with a pair that passes the field checks but is not
       a permutation (f1 = 3) writes only part of the result buffer. The rest
       still holds the previous tenant's decisions, which tf_out then writes
       into the new tenant's window.
     - isolation breach
     - The engine records the positions written in the first even
       half-iteration of a QPP job and ends the job with TABLE and no output
       on a repeat.
     - ``tf_eng`` and ``tf_eng_long`` (invalid pair, status TABLE, no result), ``tf_ilv``, ``top_decode_bad_qpp`` (fails: the HARQ output of the job is still written, see the known issues)
   * - DR-14
     - Queue 3 loads table T1 at X on engine 0, software rewrites X and forces
       a load on engine 1, and a later reuse job on engine 0 still matches
       the old tag.
     - wrong results
     - A dispatched job with reuse clear invalidates matching tags in every
       engine, and a queue reset invalidates every tag of the queue.
     - ``tf_ilv`` (invalidation by tag and by queue), ``top_decode_table``
       (reuse of an unchanged table). A rewritten table reused on another
       engine has no top-level test yet.
   * - DR-15
     - Software reads DESC_HEAD before a queue reset, the block fetches two
       more descriptors before the reset lands, and the reset clears every
       pointer. Software reposts a descriptor that already ran.
     - duplicate execution
     - DESC_HEAD and CPL_TAIL keep their final values after the reset until
       the queue is enabled again, and records carry a phase bit.
     - ``top_drain_and_reset``
   * - DR-16
     - A weight-1 tenant posts one job at a time. Its negative deficit is
       cleared whenever it runs empty, so it never repays its charge and gets
       more than twice its share.
     - unfairness
     - Only a positive deficit is cleared when a queue has no work, and a
       negative one is repaid by later refills.
     - ``sch_dr16``
