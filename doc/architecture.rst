Toile-FEC architecture
======================

Toile-FEC is built from ten units (tf_qm to tf_out) with fixed interfaces
between them, and the units reach memory through the single AXI4 master in
tf_dma. What the host sees, and the bit-exact arithmetic, are given in the
interface specification (interface.rst). Widths, field positions and codes
are defined in ``rtl/include/tf_defs.vh``, which each module includes inside
its body.

Overview
--------

.. code-block:: text

                 AXI4-Lite slave                    AXI4 256-bit master
                       |                                    ^
                  +---------+   job heads   +--------+      |
   irq[7:0] <-----|  tf_qm  |-------------->| tf_sch |   +--------+
                  +---------+               +--------+   | tf_dma |<--- clients
                    ^    |  descriptor fetch,    |       +--------+
        job ends    |    |  completion writes    | dispatch    ^
                    |    +-----------------------|-------------+
                  +--------+   results  +--------------+  load  +-------+
                  | tf_out |<-----------| tf_eng x 4   |<-------| tf_rr |
                  +--------+            | 8 x tf_map,  |        +-------+
                                        | tf_ilv,tf_itc|
                                        +--------------+

A decode job is fetched and checked by tf_qm, dispatched by tf_sch to one of
the two slots of an engine, loaded by tf_rr through tf_dma into that slot,
decoded by the eight MAP units of the engine, and written back by tf_out,
which then reports the end of the job to tf_qm for its completion record.

All units run on the single clock ``clk``. The top synchronizes the release
of ``rst_n`` in ``tf_rst_sync`` and distributes the synchronized reset.

No RAM, FIFO or macro is enabled while the reset of its unit is asserted,
including the cycles in which ``tf_rst_sync`` still holds the release. The
enables of a unit must therefore come from reset state and not from data
registers. The RAM wrappers (``tf_ram_1rw``, ``tf_ram_1r1w``) take the
``rst_n`` of the caller for this reason only. Their arrays have no reset, and
the bound checkers assert the rule on the enables of each RAM and on the
pushes of each ``tf_fifo``.

Naming
------

Signals carry the unit prefix without ``tf_`` (``qm_``, ``dma_``, ``map_``
...). Pipeline stages carry ``_s1``, ``_s2`` ... suffixes and active-low
signals ``_n``. Buses that carry one field per queue, client or unit are
flattened with the index as the outer dimension, so field i of width w sits at
``[w*i +: w]``.

Job flow between units
----------------------

A job travels as a job word of ``TF_JOB_WIDTH`` bits, which holds the
following:

* the job handle (queue, and entry of the job table of the queue in tf_qm),
* the 512-bit descriptor,
* the settings snapshot of its queue (correction, scale, iteration cap,
  latency flag, CRC polynomial, length and initial value, and the column
  permutation).

tf_qm builds the word when the job leaves its queue, so a register write
affects later jobs only. The snapshot holds the acting values, so an
iteration cap of 0 arrives as 1 and a CRC length above 24 as 24.

.. list-table:: tf_qm job ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - qm_head_valid
     - out
     - 8
     - queue q has a checked job waiting to be dispatched
   * - qm_head_job
     - out
     - 8 x TF_JOB_WIDTH
     - the word of that job
   * - sch_head_pop
     - in
     - 8
     - the scheduler takes the head job of queue q this cycle
   * - sch_return_valid, sch_return_ready, sch_return_job
     - in, out, in
     - 1, 1, TF_JOB_WIDTH
     - a preempted job goes back to the head of its queue
   * - end_valid, end_ready
     - in, out
     - 1, 1
     - end of a dispatched job, from tf_end_merge
   * - end_handle, end_status, end_half_iterations, end_cycles
     - in
     - 7, 4, 5, 32
     - its handle, status, delivered half-iterations and engine cycles
   * - qm_abort_mask
     - out
     - 8
     - level, the queues whose jobs must be dropped (queue reset, soft reset)
   * - dma_queue_busy
     - in
     - 8
     - from tf_dma

tf_qm also drives the register values and controls of the other units.

.. list-table:: tf_qm register and control ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - qm_weight, qm_inflight_cap, qm_latency_class
     - out
     - 8 x 8, 8 x 4, 8
     - queue registers for tf_sch
   * - qm_drr_quantum, qm_half_iteration_cost, qm_correction_clamp
     - out
     - 16, 8, 16
     - global DRR registers for tf_sch
   * - qm_window_base, qm_window_limit, qm_harq_base, qm_harq_limit
     - out
     - 8 x 40 each
     - window and HARQ partition of each queue, for tf_dma (and
       ``qm_harq_base`` for tf_rr)
   * - qm_stat_clear, qm_table_clear
     - out
     - 8, 8
     - one bit per queue, high when a queue reset finishes and for several
       cycles during a block soft reset
   * - qm_unit_reset
     - out
     - 1
     - resets the units at the end of a block soft reset, through a second
       ``tf_rst_sync`` in tf_top
   * - stat_queue, stat_select, stat_value
     - out, out, in
     - 3, 2, 64
     - statistics read from ``tf_out_stats``, value one cycle later

A dispatched job ends once on the end port. Jobs that tf_qm refuses
(BAD_DESCRIPTOR) or that are aborted before dispatch are completed by tf_qm
itself. A unit that holds a job of a queue in ``qm_abort_mask`` drops it
at its next step boundary, lets its outstanding DMA transactions finish and
discards their data, and then ends the job with status ABORTED through the
normal path. From the cycle it sees the abort it shows no new DMA request for
the job (a request already shown stays until it is taken). The step boundary
of an engine is the barrier of the running half-iteration, and a table load
of a waiting job stops at once (see the interleaver note).

The per-queue statistics (jobs, half-iterations, CRC failures, engine cycles)
are counted by ``tf_out_stats`` from the accepted end reports and read by
tf_qm through the ``stat_*`` ports.

Scheduler (tf_sch)
------------------

tf_sch watches the head jobs of the eight queues, the slots of the four
engines and the two units for encode and demap jobs, and dispatches at most
one job per cycle. A dispatch pops the head of the queue (``sch_head_pop``),
hands the job word to the engine (``job_valid`` with the slot), and gives
tf_rr its load command. The scheduler keeps the deficit counter and the count
of jobs in flight (dispatched and not ended) of each queue, and the charge
made at dispatch for each job handle. The end report (``end_valid`` and
``end_ready`` seen at the end port of tf_qm, with ``end_cycles``) then
corrects the deficit and frees the in-flight place.

.. list-table:: tf_sch ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - qm_head_valid, qm_head_job, sch_head_pop
     - in, in, out
     - 8, 8 x TF_JOB_WIDTH, 8
     - head jobs of the queues
   * - qm_weight, qm_inflight_cap, qm_latency_class
     - in
     - 8 x 8, 8 x 4, 8
     - from the privileged page
   * - qm_drr_quantum, qm_half_iteration_cost, qm_correction_clamp
     - in
     - 16, 8, 16
     - global DRR registers
   * - eng_slot_busy
     - in
     - 4 x 2
     - slot state of each engine
   * - eng_slot_started
     - in
     - 4 x 2
     - the job of the slot has started decoding (it can no longer be
       preempted)
   * - sch_job_valid, sch_job_slot, sch_job_word
     - out
     - 4, 1, TF_JOB_WIDTH
     - dispatch to engine e (one-hot valid)
   * - cmd_valid, cmd_ready, cmd_job, cmd_engine, cmd_slot, cmd_cancel
     - out, in, out, out, out, out
     - 1, 1, TF_JOB_WIDTH, 2, 1, 1
     - load command to tf_rr (cancel abandons the load of a preempted job)
   * - sch_cancel_valid, sch_cancel_slot, eng_cancel_ready
     - out, out, in
     - 4, 1, 4
     - empty the preloaded slot of engine e for a preemption
   * - sch_enc_job_valid, enc_job_ready, sch_enc_job_word
     - out, in, out
     - 1, 1, TF_JOB_WIDTH
     - dispatch of an encode job to tf_enc
   * - enc_unit_busy
     - in
     - 1
     - tf_enc holds a job
   * - sch_dmp_job_valid, dmp_job_ready, sch_dmp_job_word
     - out, in, out
     - 1, 1, TF_JOB_WIDTH
     - dispatch of a demap job to tf_dmp_job
   * - dmp_unit_busy
     - in
     - 1
     - tf_dmp_job holds a job
   * - sch_return_valid, sch_return_ready, sch_return_job
     - out, in, out
     - 1, 1, TF_JOB_WIDTH
     - preempted job back to tf_qm
   * - end_valid, end_ready, end_handle, end_cycles
     - in
     - 1, 1, 7, 32
     - the end reports accepted by tf_qm (the merged end port)
   * - sch_invalidate_valid, sch_invalidate_queue, sch_invalidate_address,
       sch_invalidate_k
     - out
     - 1, 3, 40, 14
     - table tag invalidation for a dispatched table job with reuse clear

Load path and engine slots
--------------------------

Each engine has two slots. tf_sch dispatches a decode job by handing its job
word to the engine with the slot number and a load command to tf_rr. tf_rr
reads the input (and the HARQ input) through its DMA client, de-rate-matches
and combines into one of its two soft buffers, writes the HARQ output, and
drains the streams into the slot, eight natural positions per cycle.

.. list-table:: tf_eng ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - eng_slot_busy
     - out
     - 2
     - the slot holds a job (from dispatch until its results are released)
   * - eng_slot_started
     - out
     - 2
     - the job of the slot has started its first half-iteration
   * - eng_table_known, eng_table_ok
     - out
     - 2, 2
     - the table load of the table-mode job of the slot has ended, and the
       table can be used (low for TABLE, a failed read or an abort). Both are
       low for a QPP job and an empty slot
   * - cancel_valid, cancel_slot, eng_cancel_ready
     - in, in, out
     - 1, 1, 1
     - preemption, which empties a preloaded slot whose job has not
       started. Ready only for such a slot, and the slot then ignores its
       load bus
   * - job_valid, job_ready, job_slot, job_word
     - in, out, in, in
     - 1, 1, 1, TF_JOB_WIDTH
     - dispatch of a job into a free slot
   * - load_valid, load_ready
     - in, out
     - 1, 1
     - one word of a slot
   * - load_slot, load_bank, load_word
     - in
     - 1, 3, 8
     - slot, sub-block (bank) and word index. Word w of bank j holds steps
       8w to 8w + 7 of sub-block j
   * - load_data
     - in
     - 192
     - position p of the word at ``[24p +: 24]`` as {d2, d1, d0}, d0 in the
       low byte. Positions past the sub-block end are don't care
   * - load_tail_valid, load_tail_data
     - in
     - 1, 96
     - the four tail entries, entry j at ``[24j +: 24]`` as above
   * - load_end_valid, load_end_slot, load_end_status
     - in
     - 1, 1, 4
     - the slot's load is complete (OK) or failed (WINDOW, HARQ, BUS,
       ABORTED). A failed job ends without decoding
   * - table_rd_*
     - both
     - read port
     - the engine's DMA client for table mode
   * - invalidate_valid, invalidate_queue, invalidate_address, invalidate_k,
       invalidate_all_of_queue
     - in
     - 1, 3, 40, 14, 1
     - table tag invalidation, passed to tf_ilv
   * - res_valid, res_ready
     - out, in
     - 1, 1
     - a job has ended and its results (if any) can be read
   * - res_job, res_status, res_half_iterations, res_cycles
     - out
     - TF_JOB_WIDTH, 4, 5, 32
     - the ended job and its outcome
   * - res_hard_addr, res_hard_data
     - in, out
     - 8, 64
     - hard decisions, word n holds bits 64n to 64n + 63, one cycle later
   * - res_llr_addr, res_llr_data
     - in, out
     - 10, 128
     - a-posteriori LLRs of steps 2p and 2p + 1 of all eight sub-blocks at
       pair address p (byte 8h + j from sub-block j at step 2p + h), one
       cycle later
   * - res_release
     - in
     - 1
     - tf_out has read everything it needs, so the result buffer is free
   * - res_release_wait
     - out
     - 1
     - a half-iteration waits for ``res_release`` in this cycle, which tf_out
       counts to the job whose results it holds
   * - qm_abort_mask
     - in
     - 8
     - jobs of these queues are dropped at a step boundary and end ABORTED

``load_tail_valid`` uses ``load_slot`` to pick the slot. ``eng_slot_started``
rises when the sequencer takes the job, a few cycles before its first
half-iteration, so a preemption can never meet the tail computation.
The engine reports each dispatched job once on ``res``: after its last
half-iteration, after a failed load, after a table error, or after an abort.
``res_release`` is given only for results with data (OK or CRC_FAIL). An end
other than OK or CRC_FAIL reports 0 half-iterations and the cycles the engine
actually spent. tf_out passes such an end on with 0 cycles, as the record
requires, and the correction of the scheduler then refunds the clamped
charge.

tf_rr has the following ports:

* a load command from tf_sch (``cmd_valid``, ``cmd_ready``, ``cmd_job``,
  ``cmd_engine``, ``cmd_slot``, and ``cmd_cancel`` for preemption),
* its DMA client,
* the load side of tf_dmp_arb for symbol input (``dmp_in_*`` and
  ``dmp_out_*``, the tf_dmp fields without the owner),
* one load bus per engine, with the load and load-end signals of the engine
  table above,
* ``eng_table_known`` and ``eng_table_ok`` of all engines, because the HARQ
  output of a table-mode job waits for its table verdict,
* ``qm_harq_base`` (8 x 40 bits) from tf_qm, because the HARQ offsets of a
  descriptor are relative to the partition base and tf_dma takes absolute
  addresses.

tf_rr reports a load end only after the HARQ output writes of the job have
their responses.

On the load bus of each engine, ``load_valid``, ``load_ready``,
``load_tail_valid`` and ``load_end_valid`` are one bit per engine, and the
other fields are shared by the four engines. ``load_tail_valid`` and
``load_end_valid`` have no ready. ``cmd_ready`` is high for any cancel, and a
cancel that matches no load in progress is ignored.

Engine internals (tf_eng, tf_ilv, tf_itc)
-----------------------------------------

tf_eng holds the two input slots (8 banks each, one 192-bit word per 8 steps
of a sub-block, tails in registers), the eight MAP units with their tail unit,
the result buffers (hard decisions and a-posteriori LLRs, each in two copies
of 8 banks), tf_ilv and tf_itc, and the job sequencing. Each memory macro
does at most one access per cycle, because the extrinsic memory and the LLR
buffers are ping-ponged and a slot is either loaded or decoded. A
hard-decision bank has one read port and one write port, because each write
reads the word it changes.

tf_ilv contains the extrinsic memory (two copies of 8 banks x 1,120 entries of
{La 9, Ls 8}, each bank split into an even-address and an odd-address half),
the permutation tables (two sets of pi and pi^-1 in 8 banks), the read
crossbar, the write network and the table loader. Reads of a half-iteration
come from one copy and writes go to the other. The two steps of a pair lie in
different halves of a bank, except in interleaved QPP half-iterations with an
odd M, where tf_ilv stalls the units in every other cycle and reads the two
steps one after the other.

.. list-table:: tf_ilv ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk, rst_n, stall
     - in
     - 1
     - clock, reset and the common stall of the engine (a clock enable for
       the read pipeline)
   * - ilv_start, ilv_decoder, ilv_mode, ilv_length, ilv_k, ilv_f1, ilv_f2,
       ilv_table_set, ilv_read_copy, ilv_check
     - in
     - 1, 1, 1, 11, 14, 14, 14, 1, 1, 1
     - settings of the half-iteration about to start. ilv_check asks for
       the verdict on the QPP pair (every half-iteration of a QPP job)
   * - read_valid, read_pair, read_segment, read_step
     - in
     - 1, 1, 1, 11
     - the common read request of the eight MAP units
   * - ilv_read_la, ilv_read_ls, ilv_read_tag
     - out
     - 16 x 9, 16 x 8, 16 x 28
     - per unit and lane (slice 2u + l), TF_MAP_READ_LATENCY - 1 unstalled
       cycles after the request (the engine adds the last register stage
       together with Lp)
   * - write_valid, write_tag, write_extrinsic, write_ls, write_hard,
       write_llr
     - in
     - 16, 16 x 28, 16 x 9, 16 x 8, 16, 16 x 8
     - the MAP outputs of one cycle, lane l of unit u in slice 2u + l
   * - ilv_stall_request
     - out
     - 1
     - a write FIFO may overflow, or the half-iteration is paced, and the
       engine must stall all units
   * - ilv_result_valid, ilv_result_address, ilv_result_hard,
       ilv_result_llr
     - out
     - 16, 16 x 11, 16, 16 x 8
     - per half-bank (slice 2b + h, h the lowest address bit), one
       natural-order result write for the result buffers of the engine
   * - ilv_idle
     - out
     - 1
     - the write network and its FIFOs are empty (half-iteration barrier)
   * - ilv_perm_known, ilv_perm_error
     - out
     - 1, 1
     - the QPP tables of the checked half-iteration are complete, and its
       pair does not permute 0 ... K-1
   * - table_load_valid, table_load_job, ilv_table_ready, ilv_table_error
     - in, in, out, out
     - 1, TF_JOB_WIDTH, 1, 1
     - load (or reuse) the table of a table-mode job into the free set.
       Ready when pi and pi^-1 are complete, error on an entry of K or
       more or a repeat
   * - invalidate_valid, invalidate_queue, invalidate_address, invalidate_k,
       invalidate_all_of_queue
     - in
     - 1, 3, 40, 14, 1
     - table tag invalidation broadcast by tf_sch and tf_qm
   * - table_load_held
     - in
     - 2
     - table sets in use by a job of the engine, which the loader does not
       overwrite
   * - ilv_table_load_set, ilv_table_status
     - out
     - 1, 4
     - with the ``ilv_table_ready`` pulse: the set that holds the table, and
       its status (OK, TABLE, WINDOW or BUS)
   * - table_rd_*
     - both
     - read port
     - the engine's DMA client

``ilv_table_ready`` is a one-cycle pulse, and the error, status and set are
valid with it. The parameter ``STALL_DELAY`` is the number of cycles between
``ilv_stall_request`` and the units stopping. A QPP pair is checked while the
engine builds its position table, from the addresses and the bank offsets of
the eight units, and ``ilv_perm_known`` and ``ilv_perm_error`` give the
verdict during half-iteration 1.

tf_itc sequences half-iterations with a barrier (all units done and the
network idle), scans the hard decisions of the finished half-iteration for the
CRC at 16 bits per cycle while the next one runs speculatively, tracks
stability as the decisions are written, and decides when the job stops.

Positions and tags
------------------

A job handle holds the queue in bits 6:4 and the entry of the job table of
the queue in bits 3:0.

A position inside an engine is written as {bank, local address} in 14 bits
(``TF_POSITION_WIDTH``): position p of a block lies in bank ``p div M`` at
address ``p mod M``. The 28-bit MAP tag carries two positions: bits 13:0 are
where the step's extrinsic is written, and bits 27:14 are the natural position
of its information bit, where the hard decision and the LLR go. The two differ
only in the odd half-iterations of table mode, where the extrinsic goes to
pi^-1(p).

MAP unit (tf_map)
-----------------

The MAP unit decodes one sub-block of M = K / 8 steps as two segments that it
runs interleaved cycle by cycle. Its beta array runs window w + 1 of a segment
backwards while its alpha array and LLR stages run window w forwards, reading
beta and the branch inputs back from the window buffer. Each array is a
radix-4 recursion that takes two cycles per pair of steps and alternates
between the two segments, so the unit retires two trellis steps per cycle. A
radix-2 step beside each recursion gives the vectors of the step in between,
and two LLR stages produce the results of both steps of a pair. A sub-block of
at most 128 steps is a single segment with windows of 64, and the unit then
idles every other cycle, which is one step per cycle. The boundary vectors of
the previous half-iteration of both decoders (38 per decoder and unit) are
kept in a RAM of the unit, except the two that the neighbours take, which sit
in registers.

The eight units of an engine are started together with identical settings
and share one stall, so they run in lockstep. ``stall`` acts as a clock
enable for the whole unit. In a stalled cycle nothing in the unit changes,
and its outputs are ignored.

.. list-table:: tf_map ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk, rst_n
     - in
     - 1
     - clock, asynchronous active-low reset
   * - map_start
     - in
     - 1
     - pulse, starts one half-iteration with the settings below
   * - map_decoder
     - in
     - 1
     - 0 for decoder 1 (natural), 1 for decoder 2 (interleaved)
   * - map_first_pass
     - in
     - 1
     - first half-iteration of the decoder, in which all stored vectors are
       replaced by uniform ones
   * - map_code
     - in
     - 1
     - TF_CODE_LTE (8 states) or TF_CODE_CCSDS (16 states)
   * - map_correction
     - in
     - 2
     - max* correction mode
   * - map_scale
     - in
     - 5
     - extrinsic scale
   * - map_length
     - in
     - 11
     - M, the sub-block length (5 to 1,120)
   * - map_unit_first
     - in
     - 1
     - this unit holds sub-block 0, so alpha at segment 0 is the known state
   * - map_alpha_in
     - in
     - 208
     - stored alpha at the end of the previous unit's segment 1 for the
       running decoder (ignored by unit 0)
   * - map_alpha_out
     - out
     - 208
     - this unit's stored alpha at the end of its segment 1 for the running
       decoder, as saved by that decoder's previous half-iteration
   * - map_beta_in
     - in
     - 208
     - stored beta at the start of the next unit's segment 0 for the running
       decoder, or the tail vector for unit 7
   * - map_beta_out
     - out
     - 208
     - this unit's stored beta at the start of its segment 0 for the running
       decoder, as saved by that decoder's previous half-iteration
   * - stall
     - in
     - 1
     - common stall of the engine
   * - map_read_valid
     - out
     - 1
     - read request for one pair of steps or one step
   * - map_read_pair
     - out
     - 1
     - 1 for steps t and t + 1, 0 for step t alone
   * - map_read_segment
     - out
     - 1
     - segment of the request (0 or 1)
   * - map_read_step
     - out
     - 11
     - t, the lower step of the request within the sub-block (0 to M - 1)
   * - map_read_ls, map_read_la, map_read_lp
     - in
     - 2 x 8, 2 x 9, 2 x 8
     - Ls, La and Lp of step t (lane 0, low bits) and of step t + 1 (lane
       1), valid TF_MAP_READ_LATENCY unstalled cycles after the request.
       Lane 1 is ignored for a single step.
   * - map_read_tag
     - in
     - 2 x 28
     - write-back tag of each lane, returned with the read data, carried
       through the window buffer and returned with the output of the step
   * - map_out_valid
     - out
     - 2
     - lane 0 holds result step k, lane 1 step k + 1. A single step uses
       lane 0 alone, so 2'b10 never occurs.
   * - map_out_tag
     - out
     - 2 x 28
     - the tag that came with the read data of the step
   * - map_out_extrinsic
     - out
     - 2 x 9
     - scaled and saturated extrinsic
   * - map_out_ls
     - out
     - 2 x 8
     - the systematic LLR of the step, passed through
   * - map_out_llr
     - out
     - 2 x 8
     - exported a-posteriori LLR, sat(L, 127)
   * - map_out_hard
     - out
     - 2
     - hard decision
   * - map_done
     - out
     - 1
     - pulse after the last result of the half-iteration
   * - map_busy
     - out
     - 1
     - a half-iteration is running

The read data latency counts unstalled cycles only. The engine holds returned
data through stalls, so the unit sees a frozen world while ``stall`` is high.
Lane l of a field of width w sits at ``[l*w +: w]``. Read requests are
issued in the beta order (windows from the segment start, pairs backwards
within a window) and results come out in the alpha order (pairs forwards). Both orders are the same function of M in all eight units,
which lets the engine derive the addresses of all units from one schedule.

The tail vector for unit 7 is computed by ``tf_map_tail`` from the four tail
entries of the running decoder, once per job and decoder, before the first
half-iteration of that decoder.

.. list-table:: tf_map_tail ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk, rst_n
     - in
     - 1
     - clock and reset
   * - tail_start
     - in
     - 1
     - pulse, computes a new tail vector from the inputs below
   * - tail_code
     - in
     - 1
     - code
   * - tail_ls, tail_lp
     - in
     - 4 x 8 each
     - systematic and parity LLR of tail steps 0 to 3 of the decoder (step j
       at ``[8*j +: 8]``, and steps beyond the code's memory are ignored)
   * - tail_beta
     - out
     - 208
     - beta at time K, state s at ``[13*s +: 13]``
   * - tail_valid
     - out
     - 1
     - tail_beta holds the result of the last start

Output (tf_out)
---------------

tf_out takes ended jobs from the ``res`` ports of the four engines in
round-robin order. For a job with status OK or CRC_FAIL it writes the hard
decisions (K / 8 bytes) and, when asked, the LLR export (K bytes) through its
DMA client. It releases the result buffer of the engine as soon as the
results are read, and passes the end to tf_qm after the last write response
of the job. A job with any other status is passed on without writes. A write refused by tf_dma turns the status into WINDOW, and a bus
error into BUS. The ports of tf_out are listed in its design note
(output.rst).

Table invalidation
------------------

The engines take one invalidation per cycle. tf_top merges the
invalidations of tf_sch, which always go first, with ``qm_table_clear``,
which can be
high for several queues at once. A pending mask holds the cleared queues, and
one ``invalidate_all_of_queue`` is sent per cycle in round-robin order, so a
clear waits at most 16 cycles.

Demapper, encoder and their job paths
-------------------------------------

Encode and demap jobs run on two single-job resources beside the engines: the
encoder ``tf_enc`` and the demap job unit ``tf_dmp_job``. tf_sch dispatches
them like decode jobs, with the same eligibility, caps and deficit charge,
each on a job port of its own. Both end their jobs on an end port of the same
shape as that of tf_out, and ``tf_end_merge`` in tf_top takes the ends of
tf_out, tf_enc and tf_dmp_job round robin onto the end port of tf_qm. tf_sch
and ``tf_out_stats`` watch the merged port, so each job is corrected and
counted once, whatever unit ran it. An encode or demap job reports 0
half-iterations and, as ``end_cycles``, the cycles from taking its job word to
offering its end (0 for an end other than OK).

The soft demapper ``tf_dmp`` is shared by demap jobs and by decode loads with
symbol input (format 2). ``tf_dmp_arb`` grants it to one requester at a time,
the load path (tf_rr, requester 0) or tf_dmp_job (requester 1). A grant
starts when a group of a requester is offered to the free demapper, which
keeps the input stable under a valid that has not been taken. The grant lasts
until the group of that requester with ``last`` has been accepted. tf_rr
raises ``last`` only with the final group of a load, while tf_dmp_job raises
it at the end of each chunk of at most 1,024 symbols, and at each chunk
boundary a waiting load wins. tf_dmp carries an owner bit through its
pipeline, and the arbiter returns each output group to the requester that
sent it. The load path reads symbol input through DMA client 1, and demap
jobs use client 8 (see the clients of tf_dma).

A requester that stops early (a cancelled or aborted load, an aborted demap
job) still ends its grant the normal way. Unless it has already sent its
group with ``last``, it sends one more group of one symbol (any data) with
``last``, and it drops the returned groups up to the one with ``out_last``.
tf_dmp_job does not stop a chunk early and does not need this extra group.

tf_dmp_job works chunk by chunk:

#. On taking a job it works out the symbol count S = E / 2b in three setup
   cycles, with the same multiplication by the inverse of 3 or 5 that the
   scheduler uses, and from it the number of chunks and the lengths of the
   last one.
#. It issues one read request per chunk (at most 256 beats, four symbols a
   beat) as fast as tf_dma takes them, so the reads run ahead of the
   demapper.
#. When the first beat of a chunk arrives, it issues the write request of
   the chunk (``2b x 64`` beats for a full chunk) and then sends the beats of
   the chunk to tf_dmp through the arbiter, with ``last`` on the final beat.
#. A packer of 96 bytes collects the returned LLR bytes and hands out one
   32-byte beat per cycle. A full chunk fills a whole number of beats, so
   only the final beat of the job can be partial, and its strobes cover
   only the written bytes.
#. Once all reads are answered, all fed chunks are written and all writes
   have their responses, it offers the end.

A read answered REGION ends the job WINDOW and a BUS beat ends it BUS, as do
the same answers to a write. An abort counts until the job offers its end,
also when all of its reads have been requested. Any of these stops new read
and write requests. The chunk being fed is finished, because its write has
been accepted, and later chunks are drained without being fed. Beats written
after the stop carry no strobes, and nothing further reaches memory. A write request is issued
only for a chunk that is fed, so each accepted write gets all of its data.
A 16-QAM job at a read latency of 100 cycles feeds 3.97 symbols per cycle in
the unit testbench (``dmp_job_throughput``), and a 1024-QAM job is bound by
the writes at 31.4 LLRs per cycle.

.. list-table:: tf_dmp ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk, rst_n
     - in
     - 1
     - clock, asynchronous active-low reset
   * - in_valid, in_ready
     - in, out
     - 1, 1
     - one group of up to four symbols
   * - in_symbols
     - in
     - 256
     - symbol n at ``[64n +: 64]`` in the memory layout (I 15:0, Q 31:16,
       s 47:32), one 32-byte beat of symbol input
   * - in_count
     - in
     - 3
     - valid symbols of the group, 1 to 4, the first in_count slots
   * - in_modulation
     - in
     - 3
     - bits per dimension minus one (0 QPSK to 4 1024-QAM)
   * - in_correction
     - in
     - 2
     - max* correction mode
   * - in_owner, in_last
     - in
     - 1, 1
     - requester of the group, and its last group, both carried to the output
   * - out_valid, out_ready
     - out, in
     - 1, 1
     - the LLRs of one input group
   * - out_llr
     - out
     - 320
     - up to 40 signed bytes, byte m at ``[8m +: 8]``, in output order (for
       each symbol its I bits then its Q bits, label bit b - 1 first)
   * - out_count
     - out
     - 6
     - valid bytes, in_count x 2b
   * - out_owner, out_last
     - out
     - 1, 1
     - as given at the input

Settings travel with each group, so jobs of different modulation or
correction follow each other without a bubble. tf_dmp_arb presents tf_dmp's
input and output ports once per requester (``load_*`` and ``job_*``, the same
fields without the owner) and holds no data of its own.

.. list-table:: tf_enc and tf_dmp_job job ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - job_valid, job_ready, job_word
     - in, out, in
     - 1, 1, TF_JOB_WIDTH
     - dispatch from tf_sch (``sch_enc_job_*`` or ``sch_dmp_job_*``)
   * - unit_busy
     - out
     - 1
     - the unit holds a job, from the job handshake until its end is taken
   * - DMA client read and write ports
     - both
     - as tf_dma
     - client 3 for tf_enc, client 8 for tf_dmp_job
   * - end_valid, end_ready, end_handle, end_status, end_half_iterations,
       end_cycles
     - out, in, out ...
     - 1, 1, 7, 4, 5, 32
     - end report to tf_end_merge
   * - qm_abort_mask
     - in
     - 8
     - jobs of these queues stop at their next request and end ABORTED

tf_sch treats ``unit_busy`` like an engine slot's busy flag, so a job is
dispatched to a unit only while it is clear and unclaimed. tf_dmp_job takes
a job whenever it holds none, so ``job_ready`` is the inverse of
``unit_busy``.

.. list-table:: tf_end_merge ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - src_end_valid, src_end_ready
     - in, out
     - 3, 3
     - end ports of tf_out (0), tf_enc (1) and tf_dmp_job (2)
   * - src_end_handle, src_end_status, src_end_half_iterations,
       src_end_cycles
     - in
     - 3 x 7, 3 x 4, 3 x 5, 3 x 32
     - their reports, source i in slice i
   * - end_valid, end_ready, end_handle, end_status, end_half_iterations,
       end_cycles
     - out, in, out ...
     - 1, 1, 7, 4, 5, 32
     - the merged port to tf_qm, tf_sch and tf_out_stats

tf_end_merge picks the next waiting source after the last one served and
holds that choice while tf_qm keeps ``end_ready`` low, so the merged report
stays stable until it is taken.

``tf_qpp_check`` (``rtl/common``) decides whether a QPP pair is a
permutation of 0 ... K - 1 without generating it, and serves tf_enc and the
load path, so neither writes anything for a pair that the engine would end
with TABLE. Because 8 divides K, the pair is a permutation if and only if f1
is coprime to K and each prime factor of K divides f2. The unit tests the first
with a binary greatest common divisor and the second as ``f2^13 mod K = 0``
(no prime occurs in K more than 13 times), by shift-and-subtract reduction,
in a few hundred cycles.

.. list-table:: tf_qpp_check ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk, rst_n
     - in
     - 1
     - clock and reset
   * - check_start
     - in
     - 1
     - pulse, checks the pair below (ignored while busy)
   * - check_k, check_f1, check_f2
     - in
     - 14 each
     - K (a multiple of 8 from 40 to 8,960), f1 and f2 (below K)
   * - check_busy
     - out
     - 1
     - a check is running
   * - check_done, check_permutation
     - out
     - 1, 1
     - done pulses once per start, and permutation holds the verdict from
       then until the next start

DMA client interface (tf_dma)
-----------------------------

tf_dma serves nine clients, and the AXI ID of a client is its client number
(four bits). The traffic of each client is listed with the AXI IDs in the
interface specification.

.. list-table:: tf_dma clients
   :header-rows: 1

   * - client
     - unit
   * - 0
     - tf_qm
   * - 1
     - tf_rr (load path)
   * - 2
     - tf_out, which only writes (its read port is tied off in tf_top)
   * - 3
     - tf_enc
   * - 4 to 7
     - table loaders of engines 0 to 3, which only read
   * - 8 (``TF_DMA_CLIENT_DEMAP``)
     - tf_dmp_job, which reads only from the window at the input address of
       a demap job and writes at its output address

Each client has a read port and a write port of the same shape. The ports of
tf_dma are the flattened arrays below, client c in slice c. The requests of
one client are served in order, and its responses come back in order.

.. list-table:: tf_dma client ports (per client)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - rd_req_valid, rd_req_ready
     - in, out
     - 1, 1
     - read request handshake
   * - rd_req_queue
     - in
     - 3
     - issuing queue
   * - rd_req_region
     - in
     - 1
     - TF_DMA_REGION_WINDOW or TF_DMA_REGION_HARQ
   * - rd_req_addr
     - in
     - 40
     - 32-byte aligned byte address
   * - rd_req_beats
     - in
     - 12
     - length in 32-byte beats, 1 to 4,095
   * - rd_valid, rd_ready
     - out, in
     - 1, 1
     - read data handshake, from the read buffer of the client in tf_dma
   * - rd_data
     - out
     - 256
     - one beat
   * - rd_last
     - out
     - 1
     - last beat of the request
   * - rd_status
     - out
     - 2
     - OK, REGION (request refused, one beat with rd_last and no data) or
       BUS (this beat had an error response)
   * - wr_req_valid, wr_req_ready, wr_req_queue, wr_req_region,
       wr_req_addr, wr_req_beats
     - in, out, in ...
     - as for reads
     - write request
   * - wr_valid, wr_ready
     - in, out
     - 1, 1
     - write data handshake
   * - wr_data, wr_strb, wr_last
     - in
     - 256, 32, 1
     - one beat, its byte strobes, last beat of the request
   * - wr_resp_valid, wr_resp_ready
     - out, in
     - 1, 1
     - one response per write request
   * - wr_resp_status
     - out
     - 2
     - OK, REGION (refused, data dropped) or BUS (any burst had an error)

A request is split into INCR bursts of at most 16 beats that do not cross a
4 KB boundary. Clients are served round robin, with the load path first
whenever it has a request waiting. Write data beats are taken only after
their request has been checked, so a client raises ``wr_req_valid`` without
waiting for ``wr_ready``. The length of a request comes from its beat count,
and ``wr_last`` only has to agree with it.

The whole request is checked against the window or HARQ partition of its
queue (``qm_window_base`` ... ``qm_harq_limit``, 40 bits per queue, from
tf_qm) before its first burst. A refused read returns one beat with status
REGION. A refused write still takes its data beats and drops them, then
answers REGION. A request of zero beats is refused with REGION.
``dma_queue_busy[q]`` is high while an accepted request of queue q has not
been answered in full, and tf_qm uses it to finish a queue reset.

The burst issue rules, the outstanding limits and the read buffer depths (a
parameter per client) are given in the tf_dma design note (dma.rst).
