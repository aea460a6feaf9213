Interleaver (tf_ilv)
====================

tf_ilv holds the extrinsic memory of the engine, the QPP position table, the
two permutation table sets and the write network. The extrinsic memory has
two copies of eight banks, and each bank holds 1,120 entries of {La 9, Ls 8}.
A half-iteration reads one copy and writes the other, and each bank macro
does one access per cycle.

The design rests on one property. In each cycle the eight MAP units ask for
the same step t of their sub-blocks, and the eight reads then fall on the
same local address in eight different banks. That address is t itself in
natural half-iterations and in table mode, and pi(t) mod M in interleaved QPP
half-iterations. We therefore do not switch addresses between banks. All
banks read the common address, and only the read data passes a crossbar.

Read path
---------

A request (``read_valid``, ``read_step``) taken in an unstalled cycle comes
back on ``ilv_read_la``, ``ilv_read_ls`` and ``ilv_read_tag`` after three
unstalled cycles. ``stall`` freezes all stages, and the RAM outputs hold
while nothing is read, so the data of a stalled request waits on the ports.

.. list-table:: read pipeline
   :header-rows: 1

   * - stage
     - work
   * - request
     - QPP table or table set read at step t
   * - 1
     - common extrinsic address, source bank and tag per unit, extrinsic read
   * - 2
     - crossbar from the eight banks into the output registers

The tag holds the natural position in bits 27:14 and the extrinsic target in
bits 13:0, both as {bank, address}. With x = jM + t for unit j:

.. list-table:: source and tags
   :header-rows: 1

   * - half-iteration
     - mode
     - read from
     - natural position
     - extrinsic target
   * - odd
     - QPP
     - x
     - x
     - x
   * - even
     - QPP
     - pi(x)
     - pi(x)
     - pi(x)
   * - odd
     - table
     - x
     - x
     - pi^-1(x), from the pi^-1 set
   * - even
     - table
     - x
     - pi(x), from the pi set
     - pi(x)

In table mode the odd half-iterations leave the extrinsic values in
interleaved order, and the even ones read the bank of the unit at x again.

QPP positions
-------------

We keep positions in the mixed radix (bank, address) with M as the address
base. Adding two positions is then an address add with one conditional
subtract of M and a 3-bit bank add, and the reduction modulo K = 8M is the
wrap of the bank. The recursion

``pi(t + 1) = pi(t) + g(t)``, ``g(t + 1) = g(t) + 2 f2``, with ``g(0) = f1 + f2``

runs one step per cycle over t = 0 ... M - 1 and writes pi(t) into a
1,120-entry table. g(0) and 2 f2 are reduced modulo K and split into (bank,
address) by three compare-subtract steps before the run. The table is ready
M + 5 cycles after the request.

The other units need no recursion. Because K = 8M,

``pi(jM + t) = pi(t) + M (f1 j + f2 M j^2 + 2 f2 t j) mod K``

and unit j finds its position at the same address as unit 0, in bank
``pi(t) div M + o(j, t)`` modulo 8. The offset o(j, t) depends only on j and
the parity of t, and we keep two sets of eight 3-bit offsets per pair.

The table is built when a QPP half-iteration starts with a pair (K, f1, f2)
that is not the one already built, which in practice is the first natural
half-iteration of a job. If an interleaved half-iteration ever starts before
the table is complete, ``ilv_stall_request`` holds the units off.

The same run checks the pair. pi permutes 0 ... K-1 if and only if the
addresses pi(t) mod M do not repeat and the eight offsets are distinct for
both parities of t. A record of 1,120 bits catches a repeated address during
the run. The verdict is therefore known before the first interleaved
half-iteration, which asks for it with ``ilv_check``. ``ilv_perm_error`` rises
a few cycles after that half-iteration starts and stays high until the next
start. For example, f1 = 3 at K = 6,144 repeats addresses because 3 divides
M = 768. We do not use the written-address record of the table loader for this
check, because a table load for the other slot can run at the same time.

Write network
-------------

Each MAP output goes through the write network as one entry {address,
extrinsic, Ls, result flag, hard decision, LLR} to the bank of its extrinsic
target. Each bank has a FIFO of 32 entries that takes up to eight entries in a
cycle, in unit order, and writes one entry per cycle into the write copy. In
even half-iterations the entry carries the result flag, and the same FIFO
output drives ``ilv_result_*`` of its bank, because the natural position and
the extrinsic target are then the same. In odd half-iterations the hard
decision and the LLR go straight to the bank of the unit, one register later.

The entries of one cycle take consecutive slots of their FIFO, and the FIFO is
written as eight interleaved columns (slot modulo 8) of four entries. No
column gets two entries in one cycle, and each column has one write port
behind one eight-way lane multiplexer. A FIFO that any lane can write at any
slot would need that multiplexer in front of every one of its 32 entries.

``ilv_stall_request`` is high while any FIFO has fewer than 16 free entries.
The engine registers the request before it becomes ``stall``, so up to eight
entries per FIFO can arrive in the cycle the request is formed and eight more
in the following one. A permutation that sends all eight units to one bank
runs at one entry per cycle. In QPP mode the eight entries of a cycle go to
eight different banks, and a FIFO holds at most one entry. ``ilv_idle`` is
high when all FIFOs are empty and no direct result is pending.

Table sets and the loader
-------------------------

Each set holds pi (eight banks of 140 words, eight positions per word) and
pi^-1 (eight banks of 1,120 positions), and carries a tag {queue, table
address, K} with a valid bit. A load request comes as a pulse on
``table_load_valid`` with the job word while the loader is idle.

.. list-table:: load outcome, one-cycle pulse
   :header-rows: 1

   * - signal
     - meaning
   * - ``ilv_table_ready``
     - the load or reuse is complete
   * - ``ilv_table_error``
     - the table cannot be used, valid with ready
   * - ``ilv_table_status``
     - ABORTED for a load whose queue is aborted, else WINDOW for a refused
       read, BUS for an error response, TABLE for an entry of K or more or a
       repeat, OK otherwise
   * - ``ilv_table_load_set``
     - the set that holds the table

A job with the reuse flag whose tag matches a valid set finishes a few cycles
after the request without any read. Otherwise the loader picks a set that is
not marked in ``table_load_held`` (an invalid one first), clears its valid
bit, and reads ``ceil(K / 16)`` beats at the table address on its DMA client
(``table_rd_*``).

The table is read in requests of one burst each. A request is shown only while
the beats requested and not yet taken, plus its own, fit in the read buffer of
32 beats that tf_dma keeps for the client. tf_dma therefore does not hold a
burst of the loader back for room, and a request that it accepts goes out on
AR as soon as it is checked and granted. Once shown, a request stays until it
is taken. Until the first beat of the load arrives, requests end at the next
16-beat boundary, so a load opens with two requests and no more than two can
be waiting in tf_dma when an abort comes early. Later requests end at the next
8-beat boundary and keep 24 to 32 beats in flight. The loader takes a beat
every two cycles, so the reads keep up with it while a request's round trip
through tf_dma and the memory stays below about 50 cycles. A request that
tf_dma has taken can still wait behind the bursts of other clients (the load
path has priority), and its burst may go out some cycles after an abort.

The loader takes eight entries per cycle. Each entry is checked against K and
split into (bank, address) by the same three compare-subtract steps as the
QPP pair. Entries arrive in index order, so each pi bank assembles its words
in a register and writes a word when it is full or ends the sub-block. The
pi^-1 entries (index i written at pi(i)) go to random banks through a second
write network with 16-entry FIFOs, and a per-bank record of written addresses
flags a repeat as the entry is written. The word assembly, record and RAMs of
both sets for one bank form one ``tf_ilv_table``, and the loader
(``tf_ilv_load``) keeps the sequencing, tags, entry split and network. A load
of K entries takes about K / 8 cycles once the data streams, for example
about 1,350 cycles at K = 8,960 with the DMA model of the testbench.

An invalidation clears the valid bit of all matching sets at once, and a load
in progress whose tag matches is not marked valid when it ends. A set in use
keeps its contents, because the engine marks it in ``table_load_held`` and
the loader does not write a held set. A failed load leaves its set invalid.

A load stops early when the bit of its queue in ``qm_abort_mask`` rises or a
beat comes back REGION or BUS. No new request is shown from the cycle the abort
is seen, or from the cycle after the faulty beat. The requests already taken by
tf_dma are drained. Their beats are taken at one per cycle and dropped, and
the load ends once the last of them has arrived and the entry pipeline is
empty. An aborted load reports ABORTED with the error flag, writes no tag and
leaves its set invalid. An abort that is seen before the set is picked ends
the load without any read, and a reuse hit is not taken for an aborted
queue.

Ports beyond the architecture table
-----------------------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``table_load_held``
     - in
     - 2
     - sets that the load must not overwrite
   * - ``ilv_table_status``, ``ilv_table_load_set``
     - out
     - 4, 1
     - see the load outcome above
   * - ``table_rd_*``
     - both
     - as tf_dma
     - the engine's DMA client, read port only
   * - ``qm_abort_mask``
     - in
     - 8
     - queues whose jobs are aborted, stops the load of such a queue
   * - ``STALL_DELAY``
     - parameter
     - 1
     - cycles from ``ilv_stall_request`` to ``stall``, sets the FIFO room

Verification
------------

``dv/units/ilv/tf_ilv_tb.sv`` drives tf_ilv as the MAP units and the DMA
would, with 6% random stalls on top of the registered stall request. Expected
positions come from plain integer arithmetic in the testbench. Each QPP pair
(K = 40, 48, 104, 1,008, 1,024, 6,144, 8,920 and 8,960) runs a natural, an
interleaved and a natural half-iteration. Each read tag, read value and
natural-order result is compared with the model, and each position must be
written once. Random tables (K = 40, 104, 1,000, 1,024 and
8,960) and a table that sends all eight units of a step, and runs of M / 8
steps, to one bank are loaded through the DMA model and run the same way. The
check cases cover two pairs that do not permute and two that do. The table
cases also cover a held set, reuse, invalidation by tag and by queue, an entry
of K, a repeat, a refused read, and aborts of a K = 8,960 load before its
first read, after its first reads and in the middle. The DMA model answers
requests in order and checks that each is one burst, continues the table
where the previous one ended and stays within the credit of 32 beats, and
that no request appears once the load's queue is aborted.

``dv/checkers/tf_ilv_chk.sv`` is bound to each write network, to tf_ilv and
to the loader. It models the occupancy of each FIFO from its ports and
asserts no overflow and one write per cycle while entries are held. It
follows one entry at a time, taken from each lane in turn, to the pop that
must return it. It also asserts these rules: the one-entry bound in QPP mode,
direct results staying in the bank of their unit, no read or hold of a set
being loaded, and no read of the QPP table while it is built.

``dv/formal/ilv/net.sby`` proves the write network at three lanes, two banks
and a FIFO depth of 4 by k-induction at depth 4. A solver-chosen entry is
written once, at the pop its order predicts and with its data, while the FIFOs
do not overflow and write whenever they hold entries. Three lanes cannot show
eight entries landing on one bank, and ``net_lanes8.sby`` proves the same at
eight lanes, two banks, a depth of 16 and a room of 8, the sizes of the
loader's network. Cover runs of both (``net_cover.sby`` and
``net_lanes8_cover.sby``) show that every lane can send to one bank in one
cycle and that the bank then holds depth - room + lanes - 1 entries with
``net_room`` low. The proofs keep the stall contract of the loader, in which
nothing is offered while ``net_room`` is low. The network of tf_ilv itself
registers its stall request, and entries keep arriving for a cycle after
``net_room`` falls. That margin (a room of 16 in 32 entries) is checked only
by ``tf_ilv_chk`` in simulation. Both tests are registered as ``tf_ilv`` and
``ilv_formal``.
