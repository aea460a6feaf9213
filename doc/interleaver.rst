Interleaver (tf_ilv)
====================

tf_ilv holds the extrinsic memory of the engine, the QPP position tables, the
two permutation table sets and the write network. The extrinsic memory has
two copies of eight banks, and each bank is split into an even-address half
and an odd-address half on separate macros of 560 entries of {La 9, Ls 8}.
A half-iteration reads one copy and writes the other, and each half-bank
macro does one access per cycle.

The MAP units work on pairs of steps. In each cycle the eight units ask for
the same steps t and t + 1 of their sub-blocks, and the reads of one step
then fall on the same local address in eight different banks. That address
is the step itself in natural half-iterations and in table mode, and
pi(t) mod M in interleaved QPP half-iterations. Two consecutive steps have
different parities, and so do their QPP addresses when M is even (f1 is odd
and f2 even, so pi(t) has the parity of t). Each half then reads one address
common to all banks, and only the read data passes a crossbar. With an odd M
the reduction modulo M can give both addresses of a pair the same parity, and
those half-iterations are paced (see below).

Read path
---------

A request (``read_valid``, ``read_pair``, ``read_step`` = t) taken in an
unstalled cycle comes back on ``ilv_read_la``, ``ilv_read_ls`` and
``ilv_read_tag`` after three unstalled cycles, with step t in lane 0 and step
t + 1 in lane 1 of each unit (index 2u + l). A request with ``read_pair`` low
reads step t alone, and lane 1 is then undefined. ``stall`` freezes all
stages, and the RAM outputs hold while nothing is read, so the data of a
stalled request waits on the ports.

.. list-table:: read pipeline
   :header-rows: 1

   * - stage
     - work
   * - request
     - QPP table or table set read at steps t and t + 1
   * - 1
     - half addresses, source bank and tag per unit and lane, extrinsic read
   * - 2
     - half select and crossbar from the eight banks into the output
       registers

The even half reads the even one of the two addresses and the odd half the
other, so a pair at t = 6 reads address 3 of both halves, and a pair at
t = 7 reads address 3 of the odd half and address 4 of the even half. The
QPP tables and the table sets are organised by step parity in the same way,
and step t sits at index (t + 1) / 2 of the even table or t / 2 of the odd
one.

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
wrap of the bank. Two recursions run side by side, one over the even steps
and one over the odd steps:

``pi(t + 2) = pi(t) + h(t)``, ``h(t + 2) = h(t) + 8 f2``, with
``pi(0) = 0``, ``pi(1) = f1 + f2``, ``h(0) = 2 (f1 + f2) + 2 f2`` and
``h(1) = h(0) + 4 f2``.

f1 + f2 and 2 f2 are reduced modulo K and split into (bank, address) by three
compare-subtract steps, as in the table loader, and h(0), h(1) and 8 f2 are
formed from them by mixed-radix adds in three more cycles. The run then
writes pi(2i) into the even table and pi(2i + 1) into the odd table at index
i, both of 560 entries. The tables are ready ``ceil(M / 2) + 8`` cycles after
the request (392 cycles at K = 6,144, 568 at K = 8,960).

The other units need no recursion. Because K = 8M,

``pi(jM + t) = pi(t) + M (f1 j + f2 M j^2 + 2 f2 t j) mod K``

and unit j finds its position at the same address as unit 0, in bank
``pi(t) div M + o(j, t)`` modulo 8. The offset o(j, t) depends only on j and
the parity of t, and we keep two sets of eight 3-bit offsets per pair. Lane 0
of a pair takes the set of the parity of t and lane 1 the other.

The tables are built when a QPP half-iteration starts with a pair (K, f1, f2)
that is not the one already built, which in practice is the first natural
half-iteration of a job. That half-iteration takes at least M / 2 cycles plus
the MAP latency, so the tables are complete before the first interleaved
half-iteration even when the pair changes on every job. If an interleaved
half-iteration ever starts before that, ``ilv_stall_request`` holds the units
off (the table-wait stall). An interleaved start that brings a new pair itself
asks for the stall in its start cycle, because the ready flag still shows the
old table in that cycle.

The same run checks the pair. pi permutes 0 ... K-1 if and only if the
addresses pi(t) mod M do not repeat and the eight offsets are distinct for
both parities of t. A record of 1,120 bits takes both addresses of a cycle
and catches a repeat, also between the two. The verdict is therefore known
before the end of the natural half-iteration that builds the tables. The
engine asks for it with ``ilv_check`` in every half-iteration of a QPP job.
``ilv_perm_known`` rises once the tables of the pair are complete (two cycles
after the start when they already are), with ``ilv_perm_error`` high if the
pair does not permute, and both stay until the next start. For example,
f1 = 3 at K = 6,144 repeats addresses because 3 divides M = 768. We do not
use the written-address record of the table loader for this check, because a
table load for the other slot can run at the same time.

Paced half-iterations
---------------------

With an odd M (K = 8 modulo 16, for example K = 1,032 or 8,920) both QPP
addresses of a pair have the same parity in most cycles, so the reads of an
interleaved QPP half-iteration would need two accesses to one half-bank. In
such a half-iteration tf_ilv raises ``ilv_stall_request`` in every cycle that
is not stalled. The engine registers the request, so every unstalled cycle of
the units is followed by at least one stalled cycle, and the half-iteration
takes about twice its usual cycles. A short sub-block with an odd M (K = 40,
for example) is paced in the same way. All other half-iterations run at full
rate.

Stage 1 of a paced pair reads step t, and the stalled cycle after it reads
step t + 1 from the address kept in stage 2. The word of step t is taken
into a holding register in that stalled cycle, because the second read may
replace it at the output of the same half. Stage 2 then reads lane 0 from the
holding register and lane 1 from the half. The writes need no special case,
because the sixteen entries of an unstalled cycle put at most two entries
into any FIFO, and the stalled cycle that follows drains one of them.

The pacing setting is taken at ``ilv_start`` (QPP mode, interleaved, odd
length) and the request is already raised in the start cycle. It stays until
the next start, so an engine that ends a job with a paced half-iteration
keeps alternating its stall until its next half-iteration starts.

Write network
-------------

Each MAP output goes through the write network as one entry {half address,
extrinsic, Ls, result flag, hard decision, LLR} to the FIFO of the half-bank
of its extrinsic target (index 2b + h, h = bit 0 of the bank-local address).
The network has sixteen lanes (index 2u + l) and sixteen FIFOs of 48 entries.
Each FIFO takes up to sixteen entries in a cycle, in lane order, and writes
one entry per cycle into its half of the write copy. In even half-iterations
the entry carries the result flag, and the same FIFO output drives
``ilv_result_*`` of its half-bank, because the natural position and the
extrinsic target are then the same. In odd half-iterations the hard decision
and the LLR of each lane go straight to the half-bank of its natural address
in the bank of the unit, one register later.

The entries of one cycle take consecutive slots of their FIFO, and the FIFO is
written as sixteen interleaved columns (slot modulo 16) of three entries. No
column gets two entries in one cycle, and each column has one write port
behind one sixteen-way lane multiplexer. The rank of a lane among the lanes
of the same FIFO comes from a parallel prefix count.

``ilv_stall_request`` is high while any FIFO has fewer than 32 free entries,
that is while it holds more than 16. The room follows from the registered
stall. A FIFO that holds 16 entries at the start of cycle c raises no
request in c, so up to sixteen entries can arrive in c. The request that
they cause in c + 1 stops the units only from c + 2, so sixteen more can
arrive in c + 1 (ROOM = 16 (1 + STALL_DELAY) = 32). Counting the two pops of
those cycles, 30 would be enough. The depth adds sixteen entries
to the room (DEPTH = ROOM + 16 = 48). The request falls once a FIFO holds 16
or fewer, and new entries arrive one cycle later, when it still holds at
least 15. A FIFO that receives entries in every cycle the units run
therefore never runs dry, and a permutation that sends all sixteen entries
of every cycle to one half-bank runs at one entry per cycle.

In QPP mode with an even M the sixteen entries of a cycle go to sixteen
different FIFOs (lane 0 of all units at one address in eight banks, lane 1 at
an address of the other parity), and a FIFO holds at most one entry. A paced
half-iteration puts up to two entries into a FIFO and holds at most two.
``ilv_idle`` is high when all FIFOs are empty and no direct result is
pending.

Table sets and the loader
-------------------------

Each set holds pi and pi^-1 in eight banks, both split by step parity. The pi
words of 1.0 (eight positions of one bank) are written as two RAMs of 140
words, one with the even slots and one with the odd slots, four positions
each. pi^-1 is split into an even and an odd RAM of 560 positions by bit 0 of
the address it is written at. A read of steps t and t + 1 then reads each of
the four RAMs of its kind once. Each set carries a tag {queue, table address,
K} with a valid bit. A load request comes as a pulse on ``table_load_valid``
with the job word while the loader is idle.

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
in a register and writes the even and odd slots of a word when it is full or
ends the sub-block. The pi^-1 entries (index i written at pi(i)) go to random
banks through a second write network (eight lanes, eight FIFOs of 16
entries), and a per-bank record of written addresses flags a repeat as the
entry is written. The word assembly, record and RAMs of both sets for one
bank form one ``tf_ilv_table``, and the loader (``tf_ilv_load``) keeps the
sequencing, tags, entry split and network. A load of K entries takes about
K / 8 cycles once the data streams, for example about 1,350 cycles at
K = 8,960 with the DMA model of the testbench, and longer when many
consecutive entries of pi fall into one bank.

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

Ports
-----

Field i of a bus of w-bit fields sits at bits [i w +: w].

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``read_valid``, ``read_pair``, ``read_segment``, ``read_step``
     - in
     - 1, 1, 1, 11
     - the common request of the units, steps t and t + 1 (t alone when
       ``read_pair`` is low)
   * - ``ilv_read_la``, ``ilv_read_ls``, ``ilv_read_tag``
     - out
     - 16 x 9, 16 x 8, 16 x 28
     - index 2u + l, lane 0 = step t
   * - ``write_valid``, ``write_tag``, ``write_extrinsic``, ``write_ls``,
       ``write_hard``, ``write_llr``
     - in
     - 16, 16 x 28, 16 x 9, 16 x 8, 16, 16 x 8
     - the MAP outputs of one cycle, index 2u + l
   * - ``ilv_result_valid``, ``ilv_result_address``, ``ilv_result_hard``,
       ``ilv_result_llr``
     - out
     - 16, 16 x 11, 16, 16 x 8
     - one natural-order result per half-bank 2b + h, with bit 0 of the
       address equal to h
   * - ``ilv_stall_request``
     - out
     - 1
     - FIFO room, table wait or pacing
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
     - cycles from ``ilv_stall_request`` to ``stall``, sets the FIFO room.
       Pacing needs 1.

Verification
------------

``dv/checkers/tf_ilv_chk.sv`` is bound to each write network, to tf_ilv and
to the loader. For each network it models the occupancy of each FIFO from the
ports and asserts no overflow and one write per cycle while entries are held.
It follows one entry at a time, taken from each lane in turn, to the pop that
must return it, and covers all lanes writing one FIFO in one cycle.

For tf_ilv it asserts these rules:

* every step read in a cycle finds its half-bank of the read copy enabled for
  a read at its address, in every mode, so no half-bank is asked for two
  accesses in one cycle,
* QPP with an even M (and every natural QPP half-iteration) never puts two
  entries into one FIFO in a cycle, while the pair permutes,
* a FIFO holds at most one entry in QPP mode, or two when paced,
* the cycle after stage 1 of a paced pair is stalled, and second reads happen
  only in paced half-iterations,
* direct results stay in the bank of their unit, with the two steps of a pair
  in different halves,
* no start while the network holds entries, and no read of the QPP tables
  while they are built,
* entries enter the write network only while ``net_room`` is high or was
  high in one of the last STALL_DELAY cycles, and a FIFO holds at most
  16 (1 + d) entries d cycles after room was last seen, which is the stall
  contract that the formal proofs of the network assume.

It covers sixteen lanes writing one FIFO in one cycle, a paced pair with both
steps in one half, and the table-wait stall. It counts the table-wait stall
cycles and prints the count at the end of a simulation when it is not zero.
With ``+forbid_table_wait`` any table-wait stall is an assertion failure. For
the loader it asserts the request and credit rules and that a set being
loaded is neither read nor held.

The unit testbench ``dv/units/ilv/tf_ilv_tb.sv`` and the proofs of the write
network in ``dv/formal/ilv`` are registered as ``tf_ilv`` and
``ilv_formal``. The testbench can also end a natural half-iteration without a
read and start the interleaved one while the QPP table is still built
(``tf_ilv_table_wait``), which no MAP unit can do, or start an interleaved
half-iteration with a new pair and no natural start
(``tf_ilv_table_wait_first``). It then expects the units to be held until
``ceil(M / 2) + 8`` cycles after the natural start, or after the interleaved
start when there is none.
