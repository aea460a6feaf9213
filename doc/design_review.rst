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
     - no test yet
   * - DR-2
     - K = 1,024 with E = 6,168 (two laps). The partition receives H + lap 1
       while the engine decodes H + lap 1 + lap 2.
     - data corruption
     - The combined circle is written after the last lap, the order of the
       saturating adds is specified, and the completion waits for the HARQ
       write responses.
     - no test yet
   * - DR-3
     - A job aborts after 5 of 16 W beats of a burst. The slave waits for the
       other 11 and every queue's writes stall.
     - hang of all tenants
     - AW is issued only when the whole burst sits in tf_dma's write buffer.
     - no test yet
   * - DR-4
     - rst_n falls with reads outstanding and the fabric is not reset. After
       the release, a new job of another queue takes the stale R beats.
     - isolation breach
     - rst_n is ARESETn of both AXI interfaces and the fabric resets with it.
       The register soft reset quiesces queue by queue before it clears the
       rest.
     - no test yet
   * - DR-5
     - CCSDS K = 8,920 has 16 segments of 18 windows against a store of 280
       vectors, and K = 8,960 needs 8,964 input positions.
     - data corruption
     - 304 boundary vectors per decoder, and the tails are held in registers
       beside the input slot.
     - no test yet
   * - DR-6
     - A HARQ write-back is checked, then the hypervisor shrinks the window and
       hands the upper half to another queue. Later bursts land in the other
       tenant's memory.
     - isolation breach
     - Window and partition registers accept writes only while the queue is
       disabled and idle, else SLVERR.
     - no test yet
   * - DR-7
     - 16-state code with saturated inputs. alpha + gamma + beta spreads over
       4,095 LSB, so a wrapped compare picks the wrong maximum.
     - silent decode errors
     - The LLR stage takes alpha and beta relative to state 0 and works in
       15-bit signed arithmetic.
     - no test yet
   * - DR-8
     - A charge of K H / 8 leaves out the fixed cost per half-iteration. A
       deficit reaches -29,595, a 15-bit counter wraps to a large credit, and
       the penalized tenant wins.
     - starvation
     - Charge H (K / 8 + C), clamp corrections, size the counter to the
       derived bounds, saturate and assert.
     - no test yet
   * - DR-9
     - A lone weight-1 queue at -13,439 needs thousands of refill steps while
       slots are free, so throughput from one queue falls to about 75%.
     - idle engines
     - Refill 2^s rounds at once, with s found by parallel compares.
     - no test yet
   * - DR-10
     - One queue streams demap jobs while another's I/Q decode load waits for
       the demapper without bound.
     - starvation
     - One demapper arbiter. A waiting decode load wins at every chunk of at
       most 1,024 symbols.
     - no test yet
   * - DR-11
     - Two latency-class jobs on busy engines preempt each other's preload
       every few cycles.
     - livelock
     - A latency-class job is never preempted, an engine's preload at most
       once per running job, and a returned job keeps its settings.
     - no test yet
   * - DR-12
     - Back-to-back early-terminated CCSDS table jobs run about 5,800 cycles,
       while a serial table build takes 8,920, so the engine idles a third of
       the time.
     - inefficiency
     - Tagged table sets with reuse, and pi^-1 built at up to eight entries
       per cycle.
     - no test yet
   * - DR-13
     - A K = 6,144 QPP job with a pair that passes the field checks but is not
       a permutation (f1 = 3) writes only part of the result buffer. The rest
       still holds the previous tenant's decisions, which tf_out then writes
       into the new tenant's window.
     - isolation breach
     - The engine records the positions written in the first even
       half-iteration of a QPP job and ends the job with TABLE and no output
       on a repeat.
     - no test yet
   * - DR-14
     - Queue 3 loads table T1 at X on engine 0, software rewrites X and forces
       a load on engine 1, and a later reuse job on engine 0 still matches
       the old tag.
     - wrong results
     - A dispatched job with reuse clear invalidates matching tags in every
       engine, and a queue reset invalidates every tag of the queue.
     - no test yet
   * - DR-15
     - Software reads DESC_HEAD before a queue reset, the block fetches two
       more descriptors before the reset lands, and the reset clears every
       pointer. Software reposts a descriptor that already ran.
     - duplicate execution
     - DESC_HEAD and CPL_TAIL keep their final values after the reset until
       the queue is enabled again, and records carry a phase bit.
     - no test yet
   * - DR-16
     - A weight-1 tenant posts one job at a time. Its negative deficit is
       cleared whenever it runs empty, so it never repays its charge and gets
       more than twice its share.
     - unfairness
     - Only a positive deficit is cleared when a queue has no work, and a
       negative one is repaid by later refills.
     - no test yet
