Scheduler design note
=====================

tf_sch (``rtl/sch/tf_sch.v``) hands decode jobs from the eight queue heads to
the two slots of each of the four engines. Latency-class queues are served
first, the others by deficit round robin. Every engine should have its next
job preloaded, so a slot that frees up is filled again within a few cycles
when any queue has work for it.

Dispatch pipeline
-----------------

We make one decision at a time and register it. The decision names a queue
and a slot. The cycle after, the decision fires: the queue's head is popped
(``sch_head_pop``) and its job word goes into the output register, which
holds the load command for tf_rr. In the cycle tf_rr takes the command
(``cmd_valid`` and ``cmd_ready``), the same job word goes to the engine on its
job port (``sch_job_valid`` of that engine, with ``sch_job_slot``). The two
handshakes therefore happen together, and the engine's ``job_ready`` is never
looked at. The slot was free when it was chosen and only tf_sch fills slots,
so it is still free then. tf_rr's ``cmd_ready`` must not depend on
``cmd_valid``.

A slot is claimed by the decision and the claim is dropped once the engine
reports the slot busy. A fire checks ``qm_head_valid`` of its queue in the
same cycle. If the head has gone (a queue reset hides it), the decision is
dropped and nothing is popped.

The choice of queue uses a registered view of the heads, so a queue is held
out of the choice for three cycles after a pop or an accepted return. That
covers the refresh of the view and the deficit charge, which lands three
cycles after the fire. The output register holds one command at a time, so
the unit dispatches at most one job every two cycles.

.. list-table:: Decision inputs
   :header-rows: 1

   * - condition
     - meaning
   * - eligible
     - head valid, decode operation, jobs in flight below the cap (a cap of 0
       acts as 1), not held and not the queue of the pending decision
   * - free slot
     - not busy and not claimed, with both slots of an idle engine chosen
       before the second slot of a busy one, lowest engine first
   * - latency candidate
     - eligible queue with ``qm_latency_class`` set
   * - round-robin candidate
     - eligible queue without the flag, a free slot, and a positive deficit

A latency candidate is taken first, in round-robin order from the last
latency queue served. Otherwise the next round-robin candidate after the last
queue served is taken.

Encode and demap jobs have no unit yet. Such a job stays at the head of its
queue and is never dispatched, so its queue makes no progress until tf_qm
completes it ABORTED on a queue reset.

Deficits
--------

Each queue has a signed 24-bit deficit that saturates at both ends. The
charge of a job is ``H (K / 8 + C)``, with H twice the effective iteration
cap (the descriptor's when non-zero and below the queue's, else the queue's
from the settings snapshot) and C ``qm_half_iteration_cost``. It is computed
in two stages after the fire, subtracted from the queue's deficit, kept per
slot for a refund and per job handle for the correction. Latency-class jobs
are not charged.

When tf_qm accepts an end report, the stored charge of its handle is read and
the deficit gets ``estimate - end_cycles`` clamped to
``qm_correction_clamp`` on both sides, three cycles later. The in-flight count
of the queue drops one cycle after the report.

When queues are eligible for a free slot and none of them has a positive
deficit, every eligible round-robin queue gets ``weight x quantum x 2^s``.
The refill runs as a four-stage pipeline: the first stage compares
``weight x quantum << s`` with the negated deficit for every queue and every
s from 0 to 15 at once, the second takes the smallest s that makes a queue
positive, the third forms the amounts (saturated to 25 bits), and the fourth
adds them. When no s reaches a positive deficit, s = 15 is used and the next
refill follows. A refill starts only when no decision is pending and no queue
is held, so that a queue whose charge has not yet landed does not miss it. A
queue with weight 0, or a quantum of 0, is never refilled and is served only
while its deficit is positive.

A positive deficit is cleared while the queue has no head, once its last
charge has landed. A negative deficit is kept and repaid by later refills
(DR-16).

The deficit cannot fall below -1,089,810. A queue is charged only while its
deficit is positive, so after its last positive value it loses at most one
charge (at most 30 x (2,047 + 255) with the 14-bit K field) and one clamped
correction of 65,535 for each of the 16 entries of its job table. That is
about an eighth of the counter's range, and tf_sch_chk asserts the bound.
Saturation at the top can happen only with weights and quanta near their
maxima, because a single refill may add up to 255 x 65,535.

A queue that runs alone is never slowed by its deficit. Weight 1 times the
reset quantum times 2^15 is 2,097,152, above the bound, so one refill always
makes it positive, and a dispatch waits at most for the three-cycle hold and
the four refill stages. The preload hides that wait, so a lone weight-1 queue
keeps the engines as busy as many queues do. The design review derives the
utilization this gives and the test that measures it (DR-9).

Preemption
----------

When a latency candidate finds no free slot, we look for an engine whose
running slot has started and whose other slot holds a job that has not
started, is not latency class, and whose engine has not had a preemption
during its running job. Among those, the engine with the fewest estimated
cycles left wins. The estimate is loaded with the running job's charge when
``eng_slot_started`` rises and counts down by one per cycle to zero.

The preemption is a decision of its own. The cycle after it, the job word of
the slot is read from a small RAM (``u_slot_jobs``, written at every
dispatch). The cycle after that, tf_sch raises ``sch_cancel_valid`` of the
engine with ``sch_cancel_slot``. The engine accepts the cancel only when
``eng_cancel_ready`` is high in the same cycle, which it gives only for a busy
slot whose job has not started. If the engine refuses, the decision is
dropped and a new one is made later. On acceptance:

* the engine empties the slot at once,
* the load command with ``cmd_cancel`` set and the job's word goes into the
  output register, so tf_rr abandons the load,
* the job word goes into the return register (``sch_return_valid``), held
  until tf_qm takes it,
* the charge is refunded the next cycle and the in-flight count drops.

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

Between the engine's cancel and tf_rr taking the cancel command, tf_rr can
still write load words into the emptied slot. The engine must ignore them,
and no new job enters the slot before tf_rr has taken the cancel.

Table tag invalidation
----------------------

A dispatched job in table mode (descriptor word 0 bit 3) with reuse clear (bit
4) raises ``sch_invalidate_valid`` for one cycle, the cycle after the engine
dispatch, with the job's queue, table address and K.

Verification
------------

The testbench (``dv/units/sch``) models eight queue heads with a return slot
each, four engines whose jobs load, decode for a random time and release, and
tf_rr's command port. It checks that every decode job is dispatched once (once
more for every preemption) and ends once, that the command and the engine
dispatch match the popped head, that no queue exceeds its cap, that a free
slot never waits 16 cycles while a queue is eligible, that preemptions hit
only preloaded, unstarted, non-latency jobs at most once per running job, and
that table jobs with reuse clear invalidate. The bound checker tf_sch_chk
asserts the handshakes, the deficit bound and the same progress rule.

.. list-table:: Test modes
   :header-rows: 1

   * - test
     - traffic
     - pass condition
   * - sch_fair
     - eight backlogged queues with weights 1, 1, 2, 2, 4, 4, 8, 8, caps of 8,
       K from 256 to 2,048, decode time from 1 to H half-iterations
     - engine-cycle share of every queue within 5% of its weight share
   * - sch_dr16
     - as sch_fair, but queue 0 posts one job at a time
     - queue 0 gets at most 5% over its weight share
   * - sch_mixed_seed*
     - random caps and iteration caps, queues 6 and 7 latency class, table
       jobs, failed loads, an encode job on queue 5, random stalls
     - every rule above

The formal harness (``dv/formal/sch``) runs tf_sch at two queues and one
engine with free heads, slots, tf_rr stalls, returns and end reports. It
checks the same progress rule (a pop within 16 counted cycles), the deficit
bound, dispatches into free slots only and one pop per cycle, as a bounded
model check of 23 cycles from reset. It is not an unbounded proof, and it
takes about ten minutes, so it is run by hand (``sby -f tf_sch.sby`` in
``dv/formal/sch``) and is not part of ``make test``. In 23 cycles the
deficits stay far from their bound, which the simulations cover instead.
