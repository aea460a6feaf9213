Output design note
==================

tf_out (``rtl/out/tf_out.v``) takes ended jobs from the ``res`` ports of the
four engines, writes the results of the jobs that have them through DMA
client 2, and passes each end to tf_qm once its writes are answered. The
engines are served round robin, starting from the one after the last served.

The unit has two halves that meet in a row ring of 256 rows of 32 bytes.
``tf_out_read`` reads the result buffer of one engine into the ring and
releases the engine as soon as the last read has returned. ``tf_out_write``
sends the rows as write requests and beats, and can still be sending the rows
of one job while the next job is read. tf_out keeps a record for each of the
two jobs that can be in the unit at once, and a record is freed when the end
report of its job is taken.

The end goes through ``tf_end_merge``, which shares the end port of tf_qm
with the encoder and the demap job unit. ``tf_out_stats`` counts the merged
reports of all operations.

Reads
-----

A job is taken when ``tf_out_read`` is idle and a record is free. Its hard
decisions and its LLRs are read side by side, the hard decisions at
``res_hard_addr`` (64 bits a cycle) and the LLRs at ``res_llr_addr`` (steps 2p
and 2p + 1 of all eight sub-blocks, 16 LLRs a cycle). An engine enables its
LLR RAMs at ``res_llr_addr`` in every cycle in which it holds a result, so the
pair address goes back to 0 after the last pair of a job and never reaches
the depth of 560 pairs. With M = K / 8 the engine is released at most
``ceil(M / 2) + 5`` cycles after the take when the job exports and
``ceil(M / 8) + 5`` cycles after it when it does not, as long as the ring has
room. At K = 6,144 that is 384 LLR reads beside 96 hard reads
and a release within 389 cycles. The test out_perf checks these bounds for
jobs that find the ring empty.

The ring is built from four 64-bit lanes (``tf_ram_1r1w``, 256 words each),
and each lane takes its own write address. Four hard words make a row, the
output beat at that offset, and a hard row is written into all four lanes at
once. The LLRs of each sub-block are gathered into 64-bit words of eight
steps. After the fourth pair of a word, the eight words are written in two
cycles, four sub-blocks at a time, and these writes go ahead of a hard row.
Word q of a row of sub-block j goes to lane ``(q + j) mod 4``, so the four
sub-blocks of each half meet four different lanes. A read that ends a word
waits one cycle when the word before ended in the previous read, which
happens only for a last word of one pair.

The export is cut into tiles of 256 steps of every sub-block (fewer in the
last tile). A tile holds eight segments, one per sub-block, of
``ceil(L / 32)`` rows each for a tile of L steps. Space in the ring is taken
in order: the hard region of ``ceil(M / 32)`` rows when the job is taken, and
then each tile during the last read of the tile before. A read waits while
the ring lacks the rows of its tile. The hard region and three tiles take at
most 227 rows, so a job that finds the ring empty waits for its fourth tile
only until its hard region has left, and a hard region with one tile (at most
99 rows) always fits once the ring has drained.

Writes
------

``tf_out_write`` walks the requests of one job at a time, in the order in
which the job took its ring rows:

#. The hard decisions go out as one request of ``ceil(M / 32)`` beats at the
   output address, once all hard rows are in the ring. Beat n holds decision
   k at bit k mod 8 of byte k div 8 for k from 256n. The byte strobes of the
   last beat above byte ``M mod 32`` are low.
#. When descriptor word 0 bit 13 is set, the segments of each tile follow
   once the tile is in the ring, sub-block 0 first. Segment j of tile t
   holds the L LLRs at natural offsets ``jM + 256t`` onwards. It becomes one
   request at the beat that holds the first byte, of
   ``ceil((s + L) / 32)`` beats where s is that offset mod 32, and each beat
   has strobes on the bytes of the segment only.

A request is raised without waiting for the beats of the one before, so
tf_dma checks it while those beats go out. The beats follow from
the ring, one per cycle, through a three-stage pipeline. It reads the row,
rotates it by ``s - 8 (j mod 4)`` bytes mod 32 (the lane of word 0 and the
offset in memory), and takes the bytes below s from the previous row of the segment. A
row leaves the ring when it is read, so the next job can take its place.

Example at K = 2,000 (M = 250). The export is one tile of 250 steps, and each
segment has eight rows, the last one of 26 bytes. Segment 3 starts at offset
750, which is byte 14 of beat 23. Its request has ``ceil((14 + 250) / 32) = 9``
beats. Beat 0 carries steps 0 to 17 in bytes 14 to 31, and beat i (i from 1
to 8) carries steps ``32i - 14`` to ``32i + 17`` with the low 14 bytes from
row i - 1. The last beat has strobes on bytes 0 to 7 (steps 242 to 249). At
K = 6,144 (M = 768) every offset is a multiple of 32, and the job sends one
request of 24 beats and 24 of 8 beats. At K = 8,960 (M = 1,120) the fifth
tile has 96 steps, so its segments have three beats. The eight
segments of a tile with L = M share the beats where two sub-blocks meet,
always on different bytes.

Release and end
---------------

``res_release`` pulses once the last read of the job has returned, while its
writes are still going. The end report of the oldest record is offered on
``end_valid`` when its requests are all issued, its engine is released and
every request has its response. Ends therefore follow the order in which the
jobs were taken. Responses come back in request order, so a response belongs
to the oldest record while that record has requests unanswered, and to the
other record otherwise.

The engine raises ``res_release_wait`` in each cycle in which its next job
waits for the release (doc/engine.rst). tf_out counts these cycles for each
engine and adds them, with the one of the release itself, to the cycles of
the job at its release. The engine leaves them out of the next job, so the
queue whose results held the engine is charged for them.

A job with any other status than OK or CRC_FAIL reads nothing and is not
released, because the engine holds no result for it. It is reported with 0
half-iterations and 0 cycles, after the end of the job taken before it.

Errors and aborts
-----------------

A response with status REGION makes the job end as WINDOW, and BUS as BUS,
with 0 half-iterations and 0 cycles. The first error of a job counts. Before
each request we check for an error of the job and for its queue in
``qm_abort_mask``, and once either is seen no further request of the job is
issued. Its remaining rows are still read, and they are dropped from the ring
in the order they were taken. The beats of requests already issued are sent,
and all responses are waited for. A job stopped by an abort ends ABORTED
unless an error was seen first. An error that is answered after the last
request still decides the status.

.. list-table:: End report
   :header-rows: 1

   * - case
     - end_status
     - end_half_iterations, end_cycles
   * - OK or CRC_FAIL, all writes answered OK
     - from the engine
     - from the engine, the cycles with the release waits added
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

``end_used_cycles`` gives the engine cycles from the engine with the release
waits added in every case, so an error end reports there what the job used.
tf_sch corrects the job's charge by this count.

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
     - 8, 10
     - hard word and LLR pair addresses, the same for every engine
   * - res_hard_data, res_llr_data
     - in
     - 4 x 64, 4 x 128
     - read data, one cycle after the address. Byte 8h + j of an LLR
       word holds step 2p + h of sub-block j
   * - res_release
     - out
     - 4
     - one pulse per job with results
   * - res_release_wait
     - in
     - 4
     - the next job of the engine waits for the release in this cycle
   * - out_wr_req_*, out_wr_*, dma_wr_*
     - both
     - as tf_dma
     - DMA client 2 write port, region WINDOW, queue from the handle
   * - end_valid, end_ready, end_handle, end_status, end_half_iterations,
       end_cycles, end_used_cycles
     - out, in, out ...
     - 1, 1, 7, 4, 5, 32, 32
     - end report to tf_qm, through tf_end_merge
   * - qm_abort_mask
     - in
     - 8
     - queues whose jobs stop at the next request

The read port of client 2 is not used and is tied off at the top.

Throughput
----------

An engine holds its result copy until ``res_release``, and the next job on
that engine needs the copy in its half-iteration 2 (doc/engine.rst). At
K = 6,144 the release comes at most 389 cycles after the take, against a
half-iteration of 449 cycles, so a job that tf_out takes at once does not
stall its engine. A job that arrives while another is read waits for that
read as well.

The writes of a K = 6,144 job are 216 beats in 25 requests. With eight write
bursts outstanding at a 100-cycle latency, we estimate that tf_dma passes
about half a beat per cycle of 8-beat bursts, which matches the read rate of
the export.
The ring lets the reads run ahead of the writes by up to 256 beats. Figures
of the whole block are measured by ``top_throughput_export`` (64 jobs of
K = 6,144 with export on every job) and are listed in README.md.

Verification
------------

The testbench (``dv/units/out``) runs four fake engines that offer random
jobs (K from 40 to 8,960, with many small and odd sizes and one job in ten
at 8,960, random status, export on or off) from random hard decisions and
LLRs, and a DMA write-port model with random stalls, response latency and
injected REGION and BUS answers. Now and then the data port stalls for hundreds of cycles, which
fills the ring, and the fake engines raise ``res_release_wait`` at random
while they hold a result. With ``+perf`` (test out_perf) the port is always
ready, the jobs come one at a time, and the release time of every job is
checked against the bound given under Reads. Each written byte is recorded with the job whose areas hold it, and
a clean job must have written the K / 8 hard bytes and K LLR bytes expected
from its packing, each once and no others. The testbench also checks these
points:

* the end status, half-iterations and cycles, the cycles with the release
  waits that the fake engine raised while it held the job,
* the used cycles of every end, whatever its status, as the engine cycles
  with those release waits,
* the ends come in the order the jobs were taken, each after all responses
  of its job and after its release,
* a job with results is taken only once every job taken before it is
  released,
* a job without results is not released and writes nothing,
* the LLR pair address stays below 560 while an engine offers or holds a
  result with data,
* no request of a job starts after an error response of that job.

The bound checker tf_out_chk asserts the handshakes, ``wr_last`` against the
length of each request, the end ordering, the room kept for gathered words
and for beats in flight, and that every ring row written lies in the
allocated part of the ring and every row read has been written.
