tf_dma design note
==================

tf_dma is the only AXI4 master of the block. It takes read and write requests
from nine clients, checks each request against the window or HARQ partition
of the issuing queue, cuts it into bursts and keeps the read and write
channels busy, while each client gets its answers in order. Reads and writes
are handled by two independent engines (``tf_dma_read`` and
``tf_dma_write``), which share no state except the per-queue busy count in
``tf_dma_busy``.

Request path
------------

Both engines take requests in the same way, through one ``tf_dma_intake`` per
client. A request of the client goes into a two-entry FIFO.
``tf_dma_check`` picks one waiting client per cycle, looks up the region and
the end address in the next stage, and compares in a third stage, which gives
the 40-bit compares a stage of their own. A request is accepted when
``base <= addr`` and ``addr + 32 * beats <= limit``. The end is computed one
bit wider than the address, so a request that would run past the top of the
40-bit space is refused. A request of zero beats is refused as well.

A checked request goes into a second two-entry FIFO and from there to the
``tf_dma_split`` of its client, which hands out one burst at a time of at
most 16 beats, cut at each 4 KB boundary. The next burst is worked out while
the current one waits for its grant, so one client can be granted in
consecutive cycles.

A check result is pushed only when the client has room for it downstream. We
keep this as a credit. The check stage counts the requests of the client that
are still in its pipeline, and a client is picked only when those plus its
queued requests fit the FIFOs behind the check.

Arbitration
-----------

The pick in ``tf_dma_check`` and the burst grant both use ``tf_dma_arb``. The
load path (client 1) wins whenever it is eligible. The other clients are
served round robin, starting from the client after the last round-robin
winner, and a grant to the load path leaves that order alone.

Reads
-----

A read burst is granted when the read buffer of its client has room for all
of its beats and fewer than 16 read bursts are out. The grant reserves the
space, which lets RREADY be tied high from the cycle after reset, and R does
not stall. Each R beat is registered once and written into the buffer of its
ID, which is the client number. AXI keeps the beats of one ID in order and
the client issues its bursts in request order, so one write pointer per
buffer is enough.

The answer side walks the checked requests of the client in order. An
accepted request takes its beats from the buffer, with ``rd_last`` on the
last one, and each beat carries OK or BUS from its RRESP. A refused request
produces a single beat with status REGION once everything before it has gone
out. The RAM output drives ``rd_data`` directly. A new RAM read is started
only in a cycle where the client port is empty or its beat is being taken,
so a client can take a beat every cycle.

.. list-table:: Read buffers
   :header-rows: 1

   * - client
     - depth in beats
     - reason
   * - 1 (load path)
     - 128
     - eight 16-beat bursts cover a 100-cycle round trip at one beat per cycle
   * - 8 (demap jobs)
     - 128
     - the same, because a demap job reads four symbols (one beat) per cycle
   * - other clients
     - 32
     - two bursts in flight

The depths are set by the ``READ_BUFFER_DEPTH`` parameter of ``tf_dma`` (nine
bits per client, client 0 in the low bits) and must be powers of two. With 32
beats a demap job could keep only two bursts in flight, about 1.3 symbols per
cycle at a 100-cycle latency. The two deep buffers together can hold all 16
outstanding read bursts.

Writes
------

The data beats of a client are accepted only once their request has been
checked, so ``wr_ready`` stays low for a few cycles after each new request.
Beats of an accepted request go into the 32-beat write buffer of the client,
and beats of a refused request are taken and dropped. Note that a client must
raise ``wr_req_valid`` without waiting for ``wr_ready``, because the data of
a request is not taken ahead of the request. The beat count of the request
decides where its data ends, and ``wr_last`` is only checked.

A write burst is granted onto AW only when all of its beats are in the buffer
and fewer than 8 write bursts are out. The grant also queues the burst for W.
W of a burst starts only after its AW handshake and streams from the buffer,
which means W does not wait for a client and does not run ahead of its
address. A client that stops supplying data in the middle of a burst holds
only its own buffer, and the writes of the other clients keep flowing.

B responses of a client come back in AW order. The bursts of the client are
queued with a flag on the last burst of each request, and errors are
collected until that last B. Each request is then answered once, in request
order, with OK, BUS (a burst had SLVERR or DECERR) or REGION (after its data
was dropped).

Queue busy
----------

``tf_dma_busy`` counts the accepted requests not yet answered, for each of
the 18 client ports and each queue. A read is answered by the handshake of
its ``rd_last`` beat and a write by the handshake of its response.
``dma_queue_busy[q]`` is the OR of the counts of queue q. It rises the cycle
after the request handshake and falls the cycle after the last answer.

Reset
-----

All control registers are reset asynchronously. The flop ``dma_run`` rises in
the first cycle after ``rst_n`` and gates the readies, so no port takes a
transfer in reset or in that first cycle.

Verification
------------

The testbench in ``dv/units/dma`` drives all nine clients against an AXI4
memory model. It predicts each outcome from the requests, the region
registers, the contents of the memory model and its error map, and does not
look inside the DUT. The bound checker ``dv/checkers/tf_dma_chk.sv`` adds the
AXI and client handshake rules and the internal invariants (buffer
accounting, outstanding counts, burst shape, arbiter priority and fairness).

.. list-table:: Test modes
   :header-rows: 1

   * - mode
     - tests
     - traffic
   * - random
     - ``dma_random_seed1`` to ``dma_random_seed3``
     - random latency, backpressure on all channels, R beats interleaved
       between IDs, SLVERR and DECERR, 30 reads and 30 writes per client of 1
       to 300 beats near region edges and 4 KB boundaries
   * - fixed
     - ``dma_fixed_latency``
     - the same traffic at a fixed 100-cycle latency without backpressure
   * - stall
     - ``dma_stalled_writer``
     - client 3 stops after 20 of 40 beats for 3,000 cycles, while four other
       clients write 12 requests each
   * - perf
     - ``dma_read_throughput``
     - client 1 reads 4,000 beats alone, then clients 0 and 2 to 5 read 1,500
       beats each at the same time, at a fixed 100-cycle latency

The scoreboard checks the following for each client:

* The AXI beats of its ID are the beats of its accepted requests, in order,
  with matching address, AxUSER, data and strobes.
* Each read beat delivered is the one the memory returned, with the matching
  status.
* Refused requests get REGION and do not reach AXI.
* A write answer follows all of its data and carries BUS when a beat of the
  request hit an error.
* ``dma_queue_busy`` matches the count of open requests that the scoreboard
  keeps, in each cycle.

The memory model checks the burst rules, the region of each burst against its
AxUSER queue and the outstanding limits. It also checks that W is not idle
for more than 4 cycles while an accepted AW still owes beats. The testbench
checks that no AW covers beats that the client has not yet handed over.

In the perf mode the steady part of each stream must carry one beat per
cycle. This applies to beats 300 to 3,700 of client 1 alone, and to the R
channel while all five other clients are mid-stream. A watchdog ends any mode
that has not finished after 400,000 cycles, or after the cycles given with
``+watchdog=``. ``dma_random_seed1``, the test of the tf_dma mutant rows, sets
60,000, about three and a half times the 17,382 cycles of its run.
