Scheduler design note
=====================

tf_sch (``rtl/sch/tf_sch.v``) hands jobs from the eight queue heads to the
resources that run them: decode jobs to the two slots of each of the four
engines, encode jobs to the encoder and demap jobs to the demap job unit.
Latency-class queues are served first, the others by deficit round robin.
Each engine should have its next job preloaded, so that a slot that frees up
is filled again within a few cycles when any queue has work for it.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - tf_sch
     - registered view of the heads, decision, output and return registers,
       ports
   * - tf_sch_slots
     - claims of slots and units, choice of the free slot and of the
       preemption candidate, per-slot bookkeeping
   * - tf_sch_charge
     - charge of a fired job
   * - tf_sch_deficit
     - deficits, in-flight counts, hold counters, correction at the end,
       refill

Dispatch pipeline
-----------------

We make one decision at a time and register it. The decision names a queue
and a resource, numbered with the slots first (slot s of engine e is 2e + s),
then the encoder (8) and the demap job unit (9). The decision fires in the
next cycle. The head of the queue is popped (``sch_head_pop``) and its job
word goes into the output register. For a slot the register holds the load
command for tf_rr. In the cycle in which tf_rr takes the command
(``cmd_valid`` and ``cmd_ready``), the same job word goes to the engine on
its job port (``sch_job_valid`` of that engine, with ``sch_job_slot``). The
two handshakes therefore happen together, and ``job_ready`` of the engine is
not looked at. The slot was free when it was chosen and only tf_sch fills
slots, so it is still free then. ``cmd_ready`` of tf_rr must not depend on
``cmd_valid``. For the encoder or the demap job unit, the register offers the
job on the port of that unit (``sch_enc_job_valid`` with ``enc_job_ready``,
or ``sch_dmp_job_valid`` with ``dmp_job_ready``) until the unit takes it.

A slot or unit is claimed by the decision. The claim is dropped once the
engine reports the slot busy, or once the unit raises ``unit_busy``
(``enc_unit_busy``, ``dmp_unit_busy``). A fire checks ``qm_head_valid`` of its
queue in the same cycle. If the head has gone (a queue reset hides it), the
decision is dropped and nothing is popped.

The choice of queue uses a registered view of the heads, so a queue is held
out of the choice for three cycles after a pop or an accepted return. This
covers the refresh of the view and the deficit charge, which lands three
cycles after the fire. The output register holds one command at a time, and
the unit dispatches at most one job every two cycles.

.. list-table:: Decision inputs
   :header-rows: 1

   * - condition
     - meaning
   * - eligible
     - head valid, jobs in flight below the cap (a cap of 0 acts as 1), not
       held and not the queue of the pending decision
   * - free resource
     - for a decode head a free slot, for an encode head a free encoder, for
       a demap head a free demap job unit
   * - free slot
     - not busy and not claimed, with both slots of an idle engine chosen
       before the second slot of a busy one, lowest engine first
   * - free unit
     - ``unit_busy`` low and not claimed
   * - latency candidate
     - eligible queue with ``qm_latency_class`` set and a free resource
   * - preemption candidate
     - eligible latency queue whose head is a decode job and no free slot
   * - round-robin candidate
     - eligible queue without the flag, a free resource, and a positive
       deficit

A latency candidate is taken first, in round-robin order from the last
latency queue served. Otherwise a preemption is decided when one is possible
(see below). Otherwise the next round-robin candidate after the last queue
served is taken. Latency-class encode and demap jobs take the free unit
first and do not preempt, so a latency queue whose head waits for a busy unit
lets other queues go ahead.

Deficits
--------

Each queue has a signed 24-bit deficit that saturates at both ends. A decode
job is charged ``N (K / 16 + C)`` when K is above 1,024 and ``N (K / 8 + C)``
when K is at most 1,024, with K / 16 rounded down. C is
``qm_half_iteration_cost``, and N is the number of half-iterations charged.
N is H, twice the effective iteration cap, except for a QPP job whose M = K / 8
is odd, which is charged ``N = H + H / 2``. The effective cap is that of the
descriptor when it is non-zero and below that of the queue, and otherwise that
of the queue from the settings snapshot.

The two forms follow the decoder schedule. With two segments a MAP unit
retires two trellis steps per cycle, so a half-iteration takes about K / 16
cycles plus a fixed part. A sub-block of up to 128 steps is a single segment
that retires one step per cycle. In a QPP job with odd M the two steps of a
pair often fall on one half-bank of the interleaver, so tf_ilv paces each of
the H / 2 interleaved half-iterations at half rate, and we charge each of them
twice. An encode job is charged ``K / 8 + ceil(E / 8)`` and a demap job its
symbol count ``E / 2b``. The charge is computed in two stages, starting the
cycle after the fire, and is 19 bits wide. It is subtracted from the deficit of
the queue, and kept per slot for a refund and per job handle for the
correction. Latency-class jobs are not charged. The largest engine estimate of
a decode job is 36,630 (K = 8,952 with QPP at a cap of 15 and C = 255).

A decode job whose input goes through a circular buffer (format 0, or format 2
after the demapper) also holds the load path of tf_rr while its buffer fills.
Such a job is charged the larger of
its engine estimate above and its load-path estimate ``ceil(E / 16) + 256``,
where 256 is ``TF_LOAD_PATH_FIXED`` in ``tf_defs.vh``. A queue of short jobs
with long fills then pays for the load path it holds. A K = 40 job with
E = 2^20 - 1, for example, is charged 65,792 instead of 140 at one iteration,
and that is the largest decode charge. The correction compares the charge
with the engine cycles that the job used, so such a job gets back at most the
clamp. The estimate is the fill time at 16 LLRs a cycle. tf_rr adds the
repetition laps of a circular buffer in its fold store at 18 or more values a
cycle (doc/rate_recovery.rst), so the same job holds the load path for about
42,700 cycles (``rr_long_e``). By the fill bound of doc/rate_recovery.rst,
``ceil(E / 16) + (2 + c) W + 256`` plus the drain, the longest that one job
can hold the load path is about 68,000 cycles, for a combining job with
E = 2^20 - 1 at K = 5,456, the largest K that folds. That figure is worked
out from the bound, not measured. Jobs whose E is little above their
non-null positions at large K spend most of their fill in the fixed part,
up to about 1,900 cycles at K = 5,456, and can be charged less than they
hold. The load-path sum is registered with the other operands in the
first stage, and the larger estimate is picked after the product in the
second.

The symbol count needs no divider. E is a multiple of 2b, so E / 2 is shifted
right for b = 2 and 4, and multiplied by the inverse of 3 or 5 modulo 2^19
(``0x2AAAB`` and ``0x4CCCD``) for b = 3 and 5, which gives the exact quotient
in the low 19 bits.

When tf_qm accepts an end report, the stored charge of its handle is read.
Three cycles later the deficit gets ``estimate - end_used_cycles``, clamped
to ``qm_correction_clamp`` on both sides. This is the same for all operations
and every status, because the end reports of tf_out, tf_enc and tf_dmp_job
reach tf_qm through one merged port. Each source keeps two counts on that
port. ``end_cycles`` goes into the completion record and is 0 for any status
but OK or CRC_FAIL. ``end_used_cycles`` is the cycles the job held its engine
or unit whatever its status, and it equals ``end_cycles`` for OK and
CRC_FAIL. A job that fails late therefore pays for what it used, and one that
fails before it runs gets its charge back up to the clamp. The in-flight count
of the queue drops one cycle after every report.

A decode job that runs to its cap is corrected by the sum of the errors of
its half-iterations. We take a half-iteration to last the MAP run of
doc/map.rst, ``W n0 + 2 ceil(L0 / 2) + P`` cycles, plus 10 cycles for the
barrier and the next start (doc/engine.rst), and a paced half-iteration to last
twice the MAP run plus 10. The fixed part with two segments is then
``W + P + 10`` with W = 32, and that is the reset C of 65, for P = 23. Above
K = 1,024 a half-iteration is charged 0, 1 or 2 cycles short (one for an odd M,
which K / 16 rounds down, and one for an odd last window). A paced job is
charged three times that error plus 10 cycles per iteration, because its three
charges hold three barriers and it runs two. A short sub-block has windows of 64 steps, so it is charged 32 or 33 cycles
short from M = 64 to 128. Below M = 64 the window is M itself, its slot is
rounded up to an even number of cycles, and the error goes from +26 at K = 48
down to -33 at K = 504. None of these errors depends on P as long as C is
``W + P + 10``.

.. list-table:: Decode charge against engine cycles, C = 65 and P = 23
   :header-rows: 1

   * - K
     - MAP cycles
     - engine cycles per half-iteration
     - charge per half-iteration
     - error
     - correction at cap 15
   * - 40
     - 35
     - 45
     - 70
     - +25
     - +750
   * - 1,024
     - 215
     - 225
     - 193
     - -32
     - -960
   * - 2,512
     - 213
     - 223
     - 222
     - -1
     - -30
   * - 6,144
     - 439
     - 449
     - 449
     - 0
     - 0
   * - 8,960
     - 615
     - 625
     - 625
     - 0
     - 0

A paced job runs one natural and one paced half-iteration per iteration and is
charged three times ``K / 16 + C`` (or ``K / 8 + C``) for them:

.. list-table:: Paced QPP jobs (odd M), per iteration, C = 65 and P = 23
   :header-rows: 1

   * - K
     - engine cycles, natural and paced
     - charge
     - error
     - correction at cap 15
   * - 40
     - 45 + 80
     - 210
     - +85
     - +1,275
   * - 1,000
     - 223 + 436
     - 570
     - -89
     - -1,335
   * - 1,032
     - 131 + 252
     - 387
     - +4
     - +60
   * - 8,920
     - 623 + 1,236
     - 1,866
     - +7
     - +105

Both tables give the cycles of this model. The engine can end a
half-iteration a cycle or two earlier (130 and 250 cycles at K = 1,032 in
``tf_eng_cycles``, doc/engine.rst), which makes the correction of such a job
slightly larger.

A job at a cap of 15 is therefore corrected by at most 990 cycles, or 1,335
when it is paced, well inside the reset clamp of 4,096, which we keep. A job
that stops early is also corrected by the half-iterations it skipped, and that
correction can still reach the clamp. A separate C for short sub-blocks would
remove their error, but one register per range would no longer follow a single
C, so we accept it. The test ``sch_dr18`` checks the rule against the cycle
model for every K from 40 to 8,960, both interleavers and every cap up to 15,
and finds 1,335 as the largest correction.

When queues are eligible for a free slot and none of them has a positive
deficit, each eligible round-robin queue gets ``weight x quantum x 2^s``.
The refill runs as a four-stage pipeline:

#. compare ``weight x quantum << s`` with the negated deficit, for all queues
   and for each s from 0 to 15 at once,
#. take the smallest s that makes a queue positive,
#. form the amounts (saturated to 25 bits),
#. add them.

When no s reaches a positive deficit, s = 15 is used and the next refill
follows. A refill starts only when no decision is pending and no queue
is held, so that a queue whose charge has not yet landed does not miss it. A
weight of 0 and a quantum of 0 act as 1, as a cap of 0 does, so every refill
lifts each queue by at least ``2^s``.

A positive deficit is cleared while the queue has no head, once its last
charge has landed. A negative deficit is kept and repaid by later refills
(DR-16).

The deficit cannot fall below -1,572,847. A queue is charged only while its
deficit is positive. After its last positive value it therefore loses at most
one charge (at most 524,287, a QPSK demap job with E = 2^20 - 2, far above the
largest decode charge) and one clamped correction of 65,535 for each of the 16
entries of its job table. That is about a fifth of the counter's range, and
tf_sch_chk asserts the bound.
Saturation at the top can happen only with weights and quanta near their
maxima, because a single refill may add up to 255 x 65,535.

A queue that runs alone is not slowed by its deficit. Weight 1 times the reset
quantum times 2^15 is 2,097,152, above the bound. One refill therefore makes
the deficit positive, and a dispatch waits at most for the three-cycle hold
and the four refill stages. The preload hides that wait, so a lone weight-1
queue keeps the engines as busy as many queues do. The design review derives
the utilization this gives and the test that measures it (DR-9).

Progress bound
--------------

A queue waits while its head is in the scheduler's view and it has fewer
jobs in flight than its cap. A queue at its cap is not eligible and is owed
nothing until a job ends. The requirements ask that no engine idles while
eligible work waits and that no tenant starves another, and they give no
bound in cycles, so we derive one from the decision rules. We count the pops
of other queues while a queue waits (its overtakes) and, apart from that, the
cycles in which some queue waits and a slot is free.

* A latency-class queue is decided before any other latency queue gets a
  second decision, and round-robin queues are decided only while no latency
  queue is a candidate. It is overtaken by at most the decision pending when
  it began to wait and one decision per other latency queue.
* A round-robin queue with a positive deficit is decided before any other
  round-robin queue gets a second decision, because the pick starts after the
  last queue served. Latency decisions go first and are not counted.
* A round-robin queue without credit waits for the other round-robin queues
  to spend their credit. Queue p is decided only while its deficit is
  positive. Each decision charges at least the smallest charge c and its
  correction gives back at most the clamp k, so with n corrections still to
  come p is decided at most ``ceil((D + n k) / (c - k))`` more times. Then
  every eligible queue is refilled, and one refill makes the waiting queue
  positive for good when its ``weight x quantum`` is above the magnitude of
  its lowest deficit plus the corrections it can still lose.
* Between pops, while a queue waits and a slot is free, the scheduler spends
  at most three held cycles, four refill stages, the decision and the fire.
  We allow 16 counted cycles, which leaves out the cycles in which tf_rr
  holds the command back.

The count also starts again when a head goes without a pop. A queue reset
can take a head away after a refill was sized for its queue or a decision
named it, and that work is lost. A queue whose head came into view during
that refill had no part in it, so it waits for a second refill. In
``corner_queue_reset_load_qpp_behind``, for example, queue 1 was popped 17
cycles after queue 0's last pop, with queue 0's decision dropped by its
reset in between.

The deficit stays above ``1 - M`` after a charge of at most M, less the
negative corrections of its jobs still in flight, because a queue is charged
only while positive and its next decision waits for the charge to land. A
refill adds to deficits of at most 0, so with a single refill step a deficit
stays at or below ``weight x quantum`` plus the positive corrections to come
and one charge on its way.

The rules above need every correction to be smaller than the smallest
charge. A correction refunds the cycles that a job did not use, so with the
reset clamp of 4,096 a queue whose jobs end far below their estimate keeps a
positive deficit, is decided again and again, and holds off the refill that a
queue without credit waits for. The overtakes of such a queue are then not
bounded, although the engine cycles it uses are.

The proof (``dv/formal/sch_progress``) checks these rules at two queues and
one engine of two slots, with weights 1 and 2, a quantum of 32, C = 4, K = 0
and a clamp of 1, so that a job is charged 8 at one iteration and 16 at two
and corrected by at most 1. Both queues may be of either class and have caps
of 1 to 3, so a queue has at most 5 corrections to come (its cap and two end
reports in the end pipeline). Here the derivation gives a lowest deficit of
``1 - 16 - 5 = -20``, which one refill of 32 lifts above the 5 corrections,
and at most ``ceil((64 + 5) / 7) = 10`` decisions of the weight-2 queue on its
credit:

.. list-table:: Bounds of the reduced harness
   :header-rows: 1

   * - rule
     - bound
   * - overtakes of a round-robin queue by the other round-robin queue
     - at most 10
   * - overtakes of a latency-class queue
     - at most 1
   * - decisions of other queues of its class while a queue is a candidate
     - at most 1
   * - counted cycles without a pop while a queue waits and a slot is free
     - at most 15
   * - deficits of round-robin queues
     - from -20 to 85 (64, the 5 corrections and one charge of 16 on its way)

A waiting latency-class queue is therefore popped within two pops, and a
waiting round-robin queue within 11 pops of round-robin queues, which take
at most 176 counted cycles in which a slot is free. Pops of a latency-class
queue come on top, because that class goes first.

The used cycles of an end are free in the harness, so any correction within
the clamp can occur. Its jobs have natural-order input, so no load-path
estimate is charged there.

Fairness over a short run
-------------------------

The 5% fairness target is set for 1,000 jobs. Over a short run the share of a
light queue moves by whole jobs, so we judge such a run by the lag bound
below, which any scheduler that follows these rules meets.

Take a run in which every queue is backlogged. Let X be the sum of
``quantum x 2^s`` over all refills so far, so a queue of weight w that took
part in every refill has been given ``w X``. Let S be the used cycles of the
queue's completed jobs, whatever their status, and L its lag, with
``S = w X - L``. L is the deficit plus the charges of the jobs dispatched and
not yet corrected, plus the used cycles of jobs that ended and have not yet
completed. A dispatch moves a charge from the deficit to the pending jobs and
a correction swaps a job's charge for its used cycles, so neither changes L.
L grows only at a refill and falls only when a job completes.

The lag has these limits:

* A queue is charged only while its deficit is positive, and the next charge
  waits for the last one to land. Its deficit therefore falls at most one
  largest charge M below 1, and then by the negative corrections of the jobs
  still open, at most its cap plus two (the two ended jobs whose correction
  is still in the end pipeline), each by at most the shortfall u of a job at
  its cap (its engine cycles less its charge). L is at least the deficit, so
  ``L >= -F`` with ``F = M + (cap + 2) u``.
* A refill adds to queues whose deficit is at most 0. When it uses s > 0,
  s - 1 made no queue positive, so each deficit was at most
  ``-w quantum 2^(s-1)`` and ends at most at its own magnitude. After a
  refill the deficit is therefore at most ``max(w quantum, F)``, and the
  pending jobs add at most one largest job J each. A queue has at most its
  cap of jobs in flight, and the completion writer holds at most 12 more
  (two in the request FIFO, two stages and eight open writes). Between
  refills L only falls, so ``L <= max(w quantum, F) + (cap + 12) J``.

With p = w / W the weight share of a queue and T the total of S over all
queues, ``S - p T = p (L1 + ... + L8) - L``. The lead of queue i over its
weight share is therefore at most ``(1 - p) F + p`` times the sum of the
upper lag limits of the other queues, and it falls short of its share by at
most ``(1 - p)`` times its own upper limit plus ``p`` times 7F.

For the fairness runs (iteration cap 6, so H = 12, caps of 8, the reset
quantum of 64 and C = 65, K up to 2,048) M is ``18 x 192 = 3,456``, a paced
QPP job with K = 1,016 or 2,040. Their circular buffers have E = 3K + 12, so
the load-path estimates (at most 641) stay below the engine estimates (at
least 1,164) and are never charged. The shortfall u is ``6 x 89 = 534`` (a
paced job with an odd M from 63 to 127, such as K = 1,016), so ``J = 3,990``
and ``F = 3,456 + 10 x 534 = 8,796``. Every queue then has
``-8,796 <= L <= 88,596``. Over 200 completions at their cap (about 500,000
engine cycles) this allows a weight-1 queue 29,000 cycles over its share of
about 17,000, and a weight-8 queue 172,000 over and 81,000 under its share of
about 134,000. Jobs in flight and completions in the writer dominate the
bound. It does not grow with the run, so it weighs less in longer runs, and
the 1,000-job runs keep the 5% target of the requirements.

The bound assumes that every backlogged queue takes part in every refill. A
queue that is not eligible when a refill starts, because its next head is
not yet in view or it is at its cap, misses that refill and falls behind by
its part of it. It also assumes that no correction reaches the clamp and no
deficit saturates, which holds for these runs. ``top_fairness_200_short``
checks every queue against this bound with ``+fairness_lag``, and the
1,000-job tests keep the 5% target. The testbench takes M and J from the jobs
of the run and prints every queue's lead and bound.

A job holds its engine for longer than its decode. It sits in its slot from
dispatch, and after its verdict the engine keeps its result buffer until tf_out
has read the results and pulses ``res_release``. With LLR export that takes
much longer than the read of the hard decisions. The charge and its
correction count decode cycles only (``end_used_cycles``), and a release stall
of the next job on the engine lands in that job's cycles, so the time that a
job holds its engine beyond its decode is not charged to its queue.

For fairness we therefore also count the occupied engine cycles. Every cycle
in which an engine holds a job in a slot goes to the oldest job it holds. A
job is then counted from its dispatch, or from the end of the job before it on
the same engine when that comes later, up to the release of its result buffer
(up to the take of its end when it has no results). The counts of one engine
add up to the cycles in which it holds any job. The lag bound above applies to
these counts as written, with the same M, u and J from the decoder schedule
and no allowance for the read or export of results. A queue whose jobs hold
their engines for time that they are not charged for drifts from its weight
share by that time, and the drift grows with the run. The bound holds only
while the uncharged time of every queue stays inside its slack.
``top_fairness_200_export`` runs the jobs of ``top_fairness_200_short`` with
LLR export on every job of the two weight-8 queues and checks both counts of
every queue against the bound (``+fairness_occupancy``).

A job that ends without results is corrected by its used cycles like any
other, so a queue whose decode jobs all fail late still pays for the engine
time they held, although their records give 0 cycles.

Preemption
----------

When a latency queue with a decode job at its head finds no free slot, we look
for an engine that meets three conditions. Its running slot has started. Its
other slot holds a job that has not started and is not latency class. It has
not had a preemption during its running job. Among those engines, the one with
the fewest estimated cycles left wins. The estimate is loaded with the running
job's charge when ``eng_slot_started`` rises and counts down by one per cycle
to zero.

The preemption is a separate decision. In the next cycle the job word of the
slot is read from a small RAM (``u_slot_jobs``, written at each dispatch). In
the cycle after that, tf_sch raises ``sch_cancel_valid`` of the engine with
``sch_cancel_slot``. The engine accepts the cancel only when
``eng_cancel_ready`` is high in the same cycle, which it gives only for a busy
slot whose job has not started. If the engine refuses, the decision is
dropped and a new one is made later. When the cancel is accepted, the engine
empties the slot at once. The load command with ``cmd_cancel`` set and the
word of the job goes into the output register, and tf_rr abandons the load.
The job word also goes into the return register (``sch_return_valid``) and
is held until tf_qm takes it. The charge is refunded in the next cycle, and
the in-flight count drops.

A new preemption waits until the return register is empty. The latency job
itself is dispatched by a normal decision into the slot once the engine
reports it free. A fire of a queue waits while a returned job of that queue
is being taken, so the returned job goes out first.

.. list-table:: Ports added for the cancel
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - sch_cancel_valid
     - out
     - 4
     - cancel request to engine e, one-hot, not held
   * - sch_cancel_slot
     - out
     - 1
     - slot to cancel
   * - eng_cancel_ready
     - in
     - 4
     - the engine empties that slot in this cycle because its job has not
       started

Between the cancel in the engine and the take of the cancel command by tf_rr,
tf_rr can still write load words into the emptied slot. The engine must ignore
them, and no new job enters the slot before tf_rr has taken the cancel.

Table tag invalidation
----------------------

A dispatched decode or encode job in table mode (descriptor word 0 bit 3)
with reuse clear (bit 4) raises ``sch_invalidate_valid`` for one cycle, the
cycle after the engine dispatch or the encoder's job handshake, with the
queue, table address and K of the job. The encoder reads the table too, so
a changed table announced by an encode job is not reused by a later decode
job.

Verification
------------

The testbench (``dv/units/sch``) models eight queue heads with a return slot
each, four engines whose jobs load, decode for a random number of
half-iterations (or, in ``sch_dr18``, for the cycles of the decoder schedule
at their cap) and release, an encoder and a demap job unit that run one job
each for a random time, and the command port of tf_rr. It checks these
rules:

* each job is dispatched once (once more for each preemption) and ends once,
* the command, the engine dispatch and the unit job ports match the popped
  head,
* a unit gets a job only while idle,
* no queue exceeds its cap,
* a free resource does not wait 16 cycles while a queue is eligible for it,
  counted from the last pop or withdrawn head,
* preemptions hit only preloaded, unstarted, non-latency jobs, at most once
  per running job,
* table jobs with reuse clear invalidate.

It also compares each charge with the formula for the operation of the job,
and each correction with the charge less the used cycles of the end, for
every charged job whatever its status. Failed loads in ``sch_mixed_seed*``
end with 0 used cycles, and aborts and bus errors there stop a decode
part-way.
The bound checker tf_sch_chk asserts the handshakes, the deficit bound and
the same progress rule.

.. list-table:: Test modes
   :header-rows: 1

   * - test
     - traffic
     - pass condition
   * - sch_fair
     - eight backlogged queues with weights 1, 1, 2, 2, 4, 4, 8, 8, caps of 8,
       K from 256 to 2,048, decode time from 1 to H half-iterations
     - engine-cycle share of every queue within 5% of its weight share,
       relative to that share
   * - sch_dr16
     - as sch_fair, but queue 0 posts one job at a time
     - queue 0 gets at most 5% over its weight share
   * - sch_dr18
     - as sch_fair, with K = 1,024 at an iteration cap of 15 on the even
       queues and K = 6,144 at a cap of 6 on the odd ones, every job decoding
       to its cap for the cycles of the model above
     - share within 5% as in sch_fair, no correction at the clamp, one
       correction per end
   * - sch_error_decode
     - queues 0 to 2 with weights 1, 2 and 4, decode jobs of K = 2,048 at one
       iteration that run to their cap (charged exactly their 386 cycles),
       every job of queue 0 ending without results after holding its engine
       a quarter longer than its charge (482 cycles)
     - engine-cycle share of every queue within 5% of its weight share
   * - sch_error_encode, sch_error_demap
     - as sch_error_decode with encode or demap jobs only, each holding its
       unit for exactly its charge, or a quarter longer on queue 0
     - unit-cycle share of every queue within 5% of its weight share
   * - sch_weight_zero, sch_quantum_zero
     - queues 0 and 1 with two decode jobs of K = 40 each, at weights 0 and
       1, or at weights 1 and 8 with a quantum of 0
     - every job dispatched and ended, no free slot idle while a queue is
       eligible
   * - sch_zero_share
     - as sch_fair, with weight 0 on queue 0 and a quantum of 0
     - share within 5% as in sch_fair, with queue 0 at weight 1
   * - sch_load
     - as sch_fair, with queue 0 posting K = 40 jobs with E = 2^20 - 1 from a
       circular buffer and the other queues decode jobs of all three formats
       with random E
     - every charge as the model gives it
   * - sch_withdraw
     - queues 0 and 1 at weight 1 with short jobs, queue 0 backlogged and its
       fetched jobs withdrawn at random as by a queue reset, queue 1 posting
       one job at a time
     - every rule above, and no withdrawn job dispatched
   * - sch_mixed_seed*
     - random caps and iteration caps, queues 6 and 7 latency class, table
       jobs, decode input of all three formats, failed loads, CRC failures
       and late errors, encode and demap jobs on every queue (a quarter of
       the jobs, more on queues 5 and 7), random stalls
     - every rule above

The formal harness (``dv/formal/sch``) runs tf_sch at two queues and one
engine, with decode jobs only and both units busy, and with free heads, slots,
tf_rr stalls, returns and end reports. It checks the same progress rule (a pop
within 16 counted cycles), the deficit bound, dispatches into empty slots
only, one pop per cycle and the ownership of jobs. Ownership means that a
popped job reaches its slot before the next pop, the job dispatched is the
job popped, no job sits in two slots, and a cancel returns the cancelled job
and no other. The check is bounded, 23 cycles from reset with ``abc bmc3``,
and runs in ``make formal``. doc/verification.rst gives the reason for the
depth and the limits of the harness.
In 23 cycles the deficits stay far from their bound, which the simulations
cover instead, and ``tf_sch_chk`` carries the same rules as concurrent
assertions.

The second harness (``dv/formal/sch_progress``) proves the progress bound
above for every reachable state, by k-induction, at the reduced settings
given there. ``tf_sch_chk`` asserts the turn rule (``a_turn``), the 16-cycle
rule and the deficit floor in all simulations. The overtake bound and the
reduced deficit window hold only at the settings of the harness, so the
checker does not carry them.
