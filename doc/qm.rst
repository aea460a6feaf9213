Queue manager (tf_qm)
=====================

tf_qm holds the register space, fetches and checks descriptors, keeps the
checked jobs of each queue ready for the scheduler and writes the completion
records. Its only path to memory is DMA client 0, with descriptor fetches on
the read port and completion records on the write port. The statistics
counters sit next to it in ``tf_out_stats``.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - tf_qm_axil
     - AXI4-Lite slave, one write and one read in flight
   * - tf_qm_regs
     - address decode, global page, soft reset sequencer, read pipeline and
       counter HI latches
   * - tf_qm_queue
     - privileged block and tenant page of one queue, queue control,
       interrupts (eight instances)
   * - tf_qm_fetch
     - fetch sizing and arbitration, beat assembly, job table occupancy
   * - tf_qm_check
     - the descriptor rules, one combinational stage
   * - tf_qm_head
     - per-queue head FIFO and return slot, descriptor store, aborts of
       waiting jobs
   * - tf_qm_cpl
     - completion requests, job table RAM, record writer

A write is applied in the cycle after both its address and its data are held,
and the response follows. A read selects its register in the cycle after the
address handshake and answers two cycles later. A read samples the registers
before a write that arrived in the same cycle is applied, and therefore
returns the old value. Reading the LO half of a counter latches its HI half,
one latch per queue and counter.

Jobs and handles
----------------

Each descriptor that arrives takes an entry of the job table of its queue.
The handle is ``{queue, entry}``, with the queue in bits 6:4. The entry holds
the software tag and the ring index in a 128 x 44 RAM indexed by the handle.
It is freed only when the completion record of the job has its write
response (or is dropped). The number of used entries is therefore the number
of jobs fetched and not yet completed. The completion ring must have room for
these jobs, and QSTATUS shows them as jobs in flight (a valid job waiting at
the head counts). The table has 16 entries, of which 15 are used, and the
count fits the 4-bit QSTATUS field. The dispatched count that the in-flight
cap limits is kept by tf_sch.

The job word is ``{settings, descriptor, handle}`` with the handle in bits
6:0, the descriptor above it and the settings snapshot on top. The snapshot
carries acting values, so an iteration cap of 0 is given as 1 and a CRC
length above 24 as 24. It is taken from the live registers while the job
waits, so it holds the settings at the moment of the pop. A job that comes
back on ``sch_return`` keeps the word it had.

Fetch
-----

Each queue has at most one fetch outstanding, and queues are served round
robin. The size of a fetch is the smallest of these:

* the posted descriptors,
* the entries left before the ring end,
* the completion ring space minus the used job table entries,
* the free job table entries,
* the free head FIFO slots,
* four.

A fetch therefore carries at most four descriptors (eight beats). A queue
becomes a candidate again only after its last descriptor has left the check
pipeline, and the size is recomputed in the cycle before the request.
Returned data then does not wait for room, and one stalled queue cannot block
the shared read port.

The fetch pointer moves when the request is issued, but DESC_HEAD moves only
as each descriptor's data arrives. Software reuses an entry as soon as
DESC_HEAD has passed it, so an earlier DESC_HEAD would let it overwrite a
descriptor whose read is still in flight. If a beat comes back with REGION or
BUS, the rest of that fetch is dropped, the fetch pointer is moved back to
DESC_HEAD, and the queue enters the error state.

Head FIFO
---------

The head FIFO of a queue holds up to four checked jobs. Only the oldest
descriptor of a queue is kept in flops, because the scheduler looks at all
eight heads in each cycle. The descriptors behind it wait in one 32 x 512
register file (``u_store``), in which queue q has words 4q to 4q + 3 as a
ring. The job table entries and the handles stay in a small flop FIFO per
queue, and an abort does not need the register file.

A push goes straight to the head when the head is free and the queue has
nothing in the store, and to the store otherwise. When the scheduler pops a
head that has descriptors behind it, the next one is read in the same cycle.
In the following cycle the head shows it straight from the read port and
copies it into its flops, so ``qm_head_valid`` and ``qm_head_job`` behave as
if all entries were flops. The read port serves the queue that the
scheduler popped before any other. An abort can pop a job whose descriptor
is still in the store, and that word is skipped without a read. Another
queue's head that is left empty is refilled, lowest queue first, in a later
cycle when the port is free. Only queues under reset lose a cycle this way,
and their heads are hidden anyway.

Completions
-----------

Refused descriptors, job ends from tf_out and aborted waiting jobs share one
request FIFO, in that priority. A request reads the job table, takes the next
slot of the ring of its queue with the current phase, and goes out as one
write request followed by one data beat. The slot is counted when the request
is taken. Up to eight records can wait for their responses, which return in
order. An OK response advances CPL_TAIL and sets IRQ_STATUS bit 0. A REGION or
BUS response marks the ring as broken and sets the error with cause 2 or 3.
From then on no write request of the queue is made until a queue reset. Its
records are dropped and free their job table entries, including a record that
was already waiting in stage 2 for its request, whose request valid then falls
without a handshake. A write whose request was taken before the error response
still completes, but its response does not move CPL_TAIL. A queue in error for
its descriptor ring still writes the records of its fetched jobs.

Drain and resets
----------------

A queue is idle when it has no fetch outstanding, no used job table entry and
``dma_queue_busy`` low. QSTATUS idle shows this, and the window, HARQ and
ring registers accept writes only while it is 1 and the queue is disabled.
Drain and queue reset wait until the queue has been idle for two cycles in a
row, which covers a request that was chosen in the same cycle as the control
write.

During a queue reset the bit of the queue in ``qm_abort_mask`` is high, its
head is hidden from the scheduler, and its waiting jobs (including one in the
return slot) are completed ABORTED at one per cycle. Jobs held by other units
come back on the end port. When the reset finishes, ``qm_stat_clear`` and
``qm_table_clear`` pulse for the queue.

The block soft reset sets reset busy on all queues at once. When all queues
are idle, the sequencer closes the slave (``regs_open`` low), which then takes
no new transfer but still takes the second half of a write whose first half
it holds. The sequencer waits until every transfer that the slave has taken
has been through the registers (``axil_busy`` low) and pulses
``qm_unit_reset`` for one cycle. The top gates the pulse into a second reset
synchronizer whose output resets all units. This includes all of tf_qm except
the AXI4-Lite slave and the sequencer, which stay on the block reset. A
response that waits for the master is held in the slave's flops, so the
master can take it during the unit reset.

The unit reset is asserted in the pulse cycle and released through the two
stages of tf_rst_sync, so ``top_unit_rst_n`` is high again three cycles after
the pulse. The sequencer counts these cycles (``SOFT_WAIT_CYCLES``) and is
idle in the first cycle out of reset, which ends STATUS busy and the SLVERR of
the other writes. A change of the synchronizer in tf_top must be matched
there, and the checker of tf_qm fails otherwise. The slave readies are also
gated with a flag that rises the cycle after the unit reset is released, so
the slave takes its first transfer two cycles after ``top_unit_rst_n`` rises,
after a soft reset and after ``rst_n`` alike.

For example, a STATUS read taken while the queues are still aborting samples
busy = 1 before the reset. A STATUS read offered after the close waits with
its AR until the units are out of reset and then reads busy = 0, and a write
that follows it is applied.

Ports beyond the job port table
-------------------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - unit_rst_n
     - in
     - 1
     - reset of everything but the slave and the sequencer
   * - qm_unit_reset
     - out
     - 1
     - one-cycle soft reset pulse towards the top
   * - qm_stat_clear, qm_table_clear
     - out
     - 8, 8
     - pulse when a queue reset finishes
   * - qm_weight, qm_inflight_cap, qm_latency_class
     - out
     - 8 x 8, 8 x 4, 8
     - SCHED fields per queue for tf_sch, cap in its acting value
   * - qm_drr_quantum, qm_half_iteration_cost, qm_correction_clamp
     - out
     - 16, 8, 16
     - the global DRR registers for tf_sch

Known limits
------------

A second preempted job of a queue waits on ``sch_return_ready`` until the
first has been popped again. Refused descriptors go to the completion writer
from the check pipeline, so while the writer waits for write responses the
shared fetch data port stalls for all queues. This cannot deadlock, because
the writer always drains. The return slots and the head descriptors are
flops (about 10 kbit), which a narrower stored descriptor could reduce.
