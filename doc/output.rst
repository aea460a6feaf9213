Output design note
==================

tf_out (``rtl/out/tf_out.v``) takes ended jobs from the ``res`` ports of the
four engines, writes the results of the jobs that have them through DMA
client 2, and passes each end to tf_qm once its writes are answered. tf_out
works on one job at a time. The engines are served round robin, starting
from the one after the last served.

The end goes through ``tf_end_merge``, which shares the end port of tf_qm
with the encoder and the demap job unit. ``tf_out_stats`` counts the merged
reports of all operations.

Operation
---------

A job with status OK or CRC_FAIL goes through these steps:

#. The hard decisions go out as one request of ``ceil(K / 256)`` beats at
   the output address. The engine gives 64 natural bits per read, so beat n
   is read as ``res_hard_addr`` 4n to 4n + 3 in four cycles and assembled
   before it enters the beat FIFO. It then holds decision k at bit k mod 8
   of byte k div 8. The byte strobes of the last beat above byte
   ``K / 8 mod 32`` are low.
#. When descriptor word 0 bit 13 is set, the LLR export follows in windows of
   32 steps. For window w we read steps 32w to 32w + 31 (fewer in the last
   window) from ``res_llr_addr`` into eight 32-byte rows, one per sub-block.
   Row j holds the bytes at natural offsets ``jM + 32w`` onwards, with
   M = K / 8. Each row becomes one request of one or two beats at its aligned
   address, shifted into place, with strobes on its bytes only.
#. ``res_release`` pulses once the last read has returned.
#. When every request has its response, the end report is offered on
   ``end_valid`` until tf_qm takes it.

For K = 6,144 the export is 192 requests of one beat, because M = 768 is a
multiple of 32. For K = 40 (M = 5) the eight rows of the single window share
two beats, and each request writes its five bytes under separate strobes.
Rows of neighbouring requests can meet in one beat, always on different
bytes.

A job with any other status is taken and reported at once, with 0
half-iterations and 0 cycles, and it is not released because the engine holds
no result for it.

Errors and aborts
-----------------

A response with status REGION makes the job end as WINDOW, and BUS as BUS,
with 0 half-iterations and 0 cycles. The first error counts. Before each
request we check for an error and for the queue of the job in
``qm_abort_mask``, and no request is started after either is seen. The beats
of requests already issued are sent, and all responses are waited for. A job
stopped by an abort ends ABORTED. An error that is answered after the last
request still decides the status.

.. list-table:: End report
   :header-rows: 1

   * - case
     - end_status
     - end_half_iterations, end_cycles
   * - OK or CRC_FAIL, all writes answered OK
     - from the engine
     - from the engine
   * - a write answered REGION first
     - WINDOW
     - 0, 0
   * - a write answered BUS first
     - BUS
     - 0, 0
   * - queue aborted before a request
     - ABORTED
     - 0, 0
   * - any other engine status
     - from the engine
     - 0, 0

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - res_valid, res_ready, res_job, res_status, res_half_iterations,
       res_cycles
     - in, out, in ...
     - 4, 4, 4 x 744, 4 x 4, 4 x 5, 4 x 32
     - the engines' result ports, engine e in slice e
   * - res_hard_addr, res_llr_addr
     - out
     - 8, 11
     - read addresses, the same for every engine
   * - res_hard_data, res_llr_data
     - in
     - 4 x 64, 4 x 64
     - read data, one cycle after the address
   * - res_release
     - out
     - 4
     - one pulse per job with results
   * - out_wr_req_*, out_wr_*, dma_wr_*
     - both
     - as tf_dma
     - DMA client 2 write port, region WINDOW, queue from the handle
   * - end_valid, end_ready, end_handle, end_status, end_half_iterations,
       end_cycles
     - out, in, out ...
     - 1, 1, 7, 4, 5, 32
     - end report to tf_qm, through tf_end_merge
   * - qm_abort_mask
     - in
     - 8
     - queues whose jobs stop at the next request

The read port of client 2 is not used and is tied off at the top.

Throughput
----------

The beats of a request are generated only after the request handshake, and
tf_dma takes the data of a request only once the request is checked. The hard
decisions of a K = 8,960 job take 140 reads, and we estimate about 150 cycles
for them. With four reads per beat, ``top_throughput`` gives 894.1 Mb/s
(337,747 cycles for its 128 jobs), against 894.3 Mb/s with whole-beat reads.
The export reads one step per cycle and then spends a few cycles on each of
its 280 requests, and we expect roughly 2,500 cycles at that size. This
estimate has not been measured against tf_dma. It is below the decode time of
such a job, but a queue that exports at every K can keep tf_out busy for a
large part of the time.

Verification
------------

The testbench (``dv/units/out``) runs four fake engines that offer random
jobs (K from 40 to 8,960, with many small and odd sizes, random status,
export on or off) from random hard decisions and LLRs, and a DMA write-port
model with random stalls, response latency and injected REGION and BUS
answers. Each written byte is recorded, and a clean job must have written
the K / 8 hard bytes and K LLR bytes expected from its packing, each once and
no others. The testbench also checks these points:

* the end status, half-iterations and cycles,
* the end comes after all responses and after the release,
* a job without results is not released and writes nothing,
* no request starts after an error response.

The bound checker tf_out_chk asserts the handshakes, ``wr_last`` against the
length of each request, and the end ordering.
