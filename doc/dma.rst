tf_dma design note
==================

tf_dma is the block's only AXI4 master. It takes read and write requests from
nine clients, checks each one against the issuing queue's window or HARQ
partition, cuts it into bursts and keeps the read and write channels busy
while every client sees its own answers in order. Reads and writes run in
two independent engines (``tf_dma_read`` and ``tf_dma_write``) that share no
state except the per-queue busy count in ``tf_dma_busy``.

Request path
------------

Both engines handle a request the same way, in one ``tf_dma_intake`` per
client. The client's request goes into a two-entry FIFO. ``tf_dma_check`` picks one waiting client per cycle, looks up
the region in the next stage together with the end address, and compares in a
third stage, so the 40-bit compares get a stage of their own. A request is
accepted when ``base <= addr`` and ``addr + 32 * beats <= limit``. The end is
computed one bit wider than the address, so a request that would run past the
top of the 40-bit space is refused, and a request of zero beats is refused
too.

A checked request goes into a second two-entry FIFO and from there to the
client's ``tf_dma_split``, which hands out one
burst at a time: 16 beats at most, cut at every 4 KB boundary. The next burst
is worked out while the current one waits for its grant, so the same client
can be granted in consecutive cycles.

The pick in ``tf_dma_check`` and the burst grant both use ``tf_dma_arb``. The
load path (client 1) wins whenever it is eligible, and the others are served
round robin from the client after the last round-robin winner. A grant to the
load path leaves the round-robin order alone.

The check result is only pushed when the client has room for it downstream.
We keep this as a credit: the check stage counts the client's requests still
in its pipeline, and a client is picked only when those plus its queued
requests fit the FIFOs behind the check.

Reads
-----

A read burst is granted when the client's read buffer has room for all its
beats and fewer than 16 read bursts are out. The grant reserves the space, so
RREADY is tied high from the cycle after reset and R never stalls. Every R beat
is registered once and written into the buffer of its ID, which is the client
number. Because AXI keeps the beats of one ID in order and the client issues
its bursts in request order, a write pointer per buffer is enough.

The answer side walks the client's checked requests in order. An accepted
request takes its beats from the buffer, with ``rd_last`` on the last one and
each beat carrying OK or BUS from its own RRESP. A refused request produces a
single beat with status REGION once everything before it has gone out. The
RAM output drives ``rd_data`` directly, and a new RAM read is started only in
a cycle where the client port is empty or its beat is being taken, so a client
can take a beat every cycle.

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
   * - every other client
     - 32
     - two bursts in flight

The depths are the ``READ_BUFFER_DEPTH`` parameter of ``tf_dma`` (nine bits per
client, client 0 in the low bits) and must be powers of two. With 32 beats a
demap job could keep only two bursts in flight, about 1.3 symbols per cycle
at a 100-cycle latency. The two deep buffers together can hold all 16
outstanding read bursts.

Writes
------

A client's data beats are accepted only once their request has been checked,
so ``wr_ready`` stays low for a few cycles after each new request. Beats of a
refused request are taken and dropped. The others go into the client's 32-beat
write buffer. Note that a client must raise ``wr_req_valid`` without waiting
for ``wr_ready``, because the data of a request is never taken ahead of it.
The beat count of the request decides where its data ends, and ``wr_last``
is only checked.

A write burst is granted onto AW only when all its beats are in the buffer and
fewer than 8 write bursts are out. The grant also queues the burst for W. W of
a burst starts only after its AW handshake and streams from the buffer, so W
never waits for a client and never runs ahead of its address. A client that
stops supplying data in the middle of a burst holds only its own buffer, and
every other client's writes keep flowing.

B responses of a client come back in AW order. The client's bursts are queued
with a flag on the last burst of each request, and errors are collected until
that last B. Every request is then answered once, in request order, with OK,
BUS (any burst had SLVERR or DECERR) or REGION (after its data was dropped).

Queue busy
----------

``tf_dma_busy`` counts, for each of the 18 client ports and each queue, the
accepted requests not yet answered. A read is answered by the handshake of
its ``rd_last`` beat and a write by the handshake of its response.
``dma_queue_busy[q]`` is the OR of the counts of queue q, so it rises the
cycle after the request handshake and falls the cycle after the last answer.

Reset
-----

Every control register is reset asynchronously. The flop ``dma_run`` rises in
the first cycle after ``rst_n`` and gates every ready, so no port takes a
transfer in reset or in that first cycle.

Verification
------------

The testbench in ``dv/units/dma`` drives all nine clients against an AXI4
memory model and predicts every outcome from the requests, the region
registers and the memory model's contents and error map. It never looks
inside the DUT. The bound checker ``dv/checkers/tf_dma_chk.sv`` adds the AXI
and client handshake rules and the internal invariants (buffer accounting,
outstanding counts, burst shape, arbiter priority and fairness).

.. list-table:: Test modes
   :header-rows: 1

   * - mode
     - what it exercises
   * - random
     - random latency, backpressure on every channel, R beats interleaved
       between IDs, SLVERR and DECERR, 30 reads and 30 writes per client of 1
       to 300 beats near region edges and 4 KB boundaries
   * - fixed
     - the same traffic at a fixed 100-cycle latency without backpressure
   * - stall
     - client 3 stops after 20 of 40 beats for 3,000 cycles, while four other
       clients write 12 requests each
   * - perf
     - client 1 reads 4,000 beats alone, then clients 0 and 2 to 5 read 1,500
       beats each at the same time, at a fixed 100-cycle latency

The scoreboard checks, for every client, that the AXI beats of its ID are
exactly the beats of its accepted requests in order (address, AxUSER, data and
strobes), that every read beat delivered is the one the memory returned with
the matching status, that refused requests get REGION and never reach AXI,
that write answers follow all their data and carry BUS when any beat of the
request hit an error, and that ``dma_queue_busy`` matches its own count of
open requests every cycle. The memory model checks the burst rules, the
region of every burst against its AxUSER queue, the outstanding limits and
that W is never idle for more than 4 cycles while an accepted AW still owes
beats. The testbench also checks that no AW ever covers beats the client has
not yet handed over.

In the perf mode the steady part of each stream must carry one beat every
cycle: beats 300 to 3,700 of client 1 alone, and the R channel while all five
other clients are mid-stream. A watchdog ends any mode that has not finished
after 400,000 cycles.
