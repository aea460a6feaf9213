Engine design note
==================

An engine (tf_eng) decodes one job at a time with eight MAP units that run in
lockstep on the eight sub-blocks of the block. Each unit takes two trellis
steps per cycle, so every bus between the units and the rest of the engine has
two lanes per unit. Around them sit two input slots,
the interleaver (tf_ilv), the half-iteration control (tf_itc), the tail unit
and the result buffers. While one slot is decoded the other one loads the next
job, so a busy engine goes from one job to the next with a short gap.

The engine is split into these files:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - tf_eng
     - the connections of the parts below, tf_ilv and tf_itc
   * - tf_eng_jobs
     - slot and job bookkeeping, table loads, cancels, ends before decoding
       and the result port
   * - tf_eng_array
     - the eight MAP units with their chains, the stall and the read path
   * - tf_eng_seq
     - the sequencer: job settings and the tail vectors of both decoders
   * - tf_eng_slots
     - the two input slots, split into even and odd words, and their tail
       registers
   * - tf_eng_result
     - hard decisions and LLRs in two copies, stability detection, CRC and
       tf_out reads
   * - tf_itc
     - half-iteration sequencing, barrier, early termination and the job end
   * - tf_itc_crc
     - the CRC scanner

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - organisation
     - access per cycle
   * - input slots
     - 2 slots x 8 banks x 2 halves x 70 words of 192 bits (tf_ram_1rw, each
       on three fakeram7_128x64)
     - one load write or one decode read per half
   * - tails
     - 2 x 96 bits of flops
     - written with load_tail_valid
   * - hard decisions
     - 2 copies x 8 banks x 2 parities x 19 words of 32 bits (tf_ram_1r1w
       with ``FORCE_MACRO``)
     - one result read-modify-write or one natural read per parity
   * - a-posteriori LLRs
     - 2 copies x 8 banks x 2 halves x 560 bytes (tf_ram_1rw)
     - one result write or one tf_out read per half
   * - extrinsic memory and tables
     - inside tf_ilv
     - see the architecture document

Hard-decision bank j of a copy holds the 64-bit natural words that overlap
sub-block j, so word i of the bank is natural word ``floor(jM / 64) + i``.
Only the bits of sub-block j are kept up to date in it, and a sub-block of at
most 1,120 bits overlaps at most 19 words. A word is kept as its 32 even and
its 32 odd positions in two RAMs. The word index of a write is the difference
of bits 10 to 6 of the position and of the bank base, modulo 32. This is
exact because a bank spans fewer than 32 words. A result write reads the
half word, puts the new bit in and writes it back one cycle later. When a
write follows a write to the same half word in the next cycle, it takes the
half word from the pipeline instead of the RAM, because the RAM gives X for a
read of the address that it writes in the same cycle.

A bank gets up to two results per cycle, one at an even and one at an odd
bank-local address (lanes 2j and 2j + 1 of the result bus). The natural
position is ``jM`` plus the address, so for an odd ``jM`` the even address is
the odd position and the two lanes swap before the hard decisions. The LLRs
are kept by address parity and need no swap. A tf_out LLR read at pair
address p reads both halves of every bank, steps 2p and 2p + 1.

The writes are not gathered into words first. In odd half-iterations bank j
gets the decisions of unit j straight from the unit, two interleaved streams
of ascending pairs (one per segment). In even half-iterations the decisions
come out of tf_ilv's write network at their natural positions, in the order
of the interleaver. That order is pseudo-random in QPP mode and arbitrary in
table mode, and a word is seldom finished by consecutive writes. Each bank
therefore needs a separate read and write port in each cycle. The 32 halves
of an engine are ``tf_ram_1r1w`` instances of 19 x 32 bits, each placed on a
macro with ``FORCE_MACRO`` although it is below the 4,096-bit threshold of
the wrappers.

A natural read (a 16-bit CRC chunk or a 64-bit tf_out word) reads each bank
whose sub-block overlaps it and ORs the words, each masked to the sub-block of
its bank. We register only the two edges of the bits of the bank in the chunk
or the word, and form the mask beside the RAM read. For example, at K = 1,000
(M = 125) tf_out word 1 covers bits 64 to 127. Bank 0 gives bits 64 to 124
from its word 1, and bank 1 gives bits 125 to 127 from its word 0. Each copy
keeps the bank bases of the job that wrote it, because tf_out can read a held
copy of one job while the next job, with another M, writes the other copy.
Bits at K and above read as 0. A copy is not read while it is written, and the
CRC scan and tf_out do not read the same copy, so the read port of a bank
serves one user at a time. The checker tf_eng_result_chk asserts this, and
also that each write lies inside the sub-block of its bank. tf_out reads a
256-bit output beat as four words in four cycles.

Word w of bank j of a slot holds steps 8w to 8w + 7 of sub-block j, each as
{d2, d1, d0}. The even words of a bank sit in one RAM and the odd words in
another, at address ``w / 2``. A pair of steps lies in one word or in two
adjacent words, and two adjacent words are never in the same RAM, so every
request reads each RAM at most once. This holds for any order of the
requests, which keeps the slots independent of the MAP schedule. The split
costs 321 um2 of macro footprint per bank and slot over the 1.0 RAM of three
fakeram_256x64, and the per-segment word registers of 1.0 (384 flops per
bank) are no longer needed. A slot is either loaded or decoded, not both, and
its RAMs see one access per cycle. The tail entries are loaded with
``load_tail_valid``, which uses ``load_slot`` to pick the slot.

Job sequencing
--------------

A job enters a free slot on the dispatch port. The slot then waits for its
load end, and a table-mode job also asks tf_ilv for its table. Table loads are
issued one at a time and tf_ilv picks the set, avoiding the sets marked in
``table_load_held`` (the running job's set and a set already loaded for the
waiting job). Jobs are decoded in dispatch order.

A waiting job that cannot run ends without decoding, as soon as nothing is in
flight for it. This happens after a failed load (with the load end status),
after a table error (with the status that tf_ilv reports, TABLE or the DMA
error) and after an abort of its queue (ABORTED). Such ends report 0
half-iterations and 0 cycles, and they can overtake the running job on the
result port.

An abort also stops a table load of the job that is in progress. tf_ilv
issues no further table read, drains the reads already issued and then
reports the load as aborted. The job ends ABORTED, and its slot is freed when
the end is taken, a few cycles after the last beat already requested has
arrived. An aborted job that is still waiting for its table load to be issued
does not get one.

``eng_table_known`` and ``eng_table_ok`` of a slot show the outcome of its
table load from the cycle after ``ilv_table_ready`` until the slot is free.
tf_rr holds the HARQ output of a table-mode job until then, so a table that
is not a permutation leaves no HARQ output.

A job that can run takes the sequencer. We latch its settings, compute the
two tail vectors with tf_map_tail (one run per decoder, a few cycles each)
and hand the job to tf_itc. The half-iteration cap is ``2 c`` with c the
descriptor cap when it is non-zero and below the queue cap, and the queue cap
of 0 acts as 1.

Half-iteration schedule
-----------------------

tf_itc starts each half-iteration h with one pulse to the eight MAP units and
tf_ilv. Odd h run decoder 1 and even h decoder 2. The first pass of each
decoder (h = 1 and 2) uses uniform stored vectors. tf_ilv reads extrinsic copy
``h mod 2`` and writes the other copy.

The MAP units issue one read request per cycle, alternating between their two
segments. A request names a step t and a pair flag. With the flag set it
asks for steps t and t + 1, which go to lanes 0 and 1, and without it for
step t alone on lane 0 (the single step of an odd window). The engine takes
the request of unit 0 as the common one (the checker asserts that all eight
units agree), reads the words of both steps in each bank of the decoding slot
and picks the two entries. Lp is d1 for decoder 1 and d2 for decoder 2. In
half-iteration 1, Ls is d0 from the slot and La is 0. Later, Ls and La come
from tf_ilv, which stores Ls next to each extrinsic. The data of tf_ilv and
Lp are registered together, and the units get them four unstalled cycles
after the request.

For example, at K = 2,512 (M = 314) segment 1 starts at step 157, and its
first window asks for the pairs (187, 188), (185, 186), (183, 184) and so on.
The first two pairs lie in word 23. The pair (183, 184) takes step 183 from
word 22 in the even RAM and step 184 from word 23 in the odd RAM.

Every bus between the units, the slots, tf_ilv and the result buffers
carries lane l of unit u at index ``2u + l``, so a field of width w sits at
``[(2u + l) w +: w]``.

.. list-table::
   :header-rows: 1

   * - bus
     - lanes
     - fields and widths
   * - read request (unit 0)
     - 1
     - ``read_valid``, ``read_pair``, ``read_segment``, ``read_step`` (11)
   * - slot data
     - 16
     - ``slot_ls_s2`` (8), ``slot_lp_s2`` (8)
   * - tf_ilv read data
     - 16
     - ``ilv_read_la`` (9), ``ilv_read_ls`` (8), ``ilv_read_tag`` (28)
   * - MAP outputs to tf_ilv
     - 16
     - ``write_valid``, ``write_tag`` (28), ``write_extrinsic`` (9),
       ``write_ls`` (8), ``write_hard``, ``write_llr`` (8)
   * - results to tf_eng_result
     - 16, index ``2b + h`` for bank b and bit 0 h of the bank-local address
     - ``result_valid``, ``result_address`` (11), ``result_hard``,
       ``result_llr`` (8)

Lane 1 of a MAP output is valid only together with lane 0. The tag keeps the
1.0 layout in each lane, with the natural position in bits 27 to 14 and the
extrinsic target in bits 13 to 0, both as {bank, address}.

The alpha and beta chains are wired unit to unit: ``map_alpha_in`` of unit j
is ``map_alpha_out`` of unit j - 1, and ``map_beta_in`` of unit j is
``map_beta_out`` of unit j + 1. Unit 7 gets the tail vector of the running
decoder.

A half-iteration takes ``W n0 + 2 ceil(L0/2) + P`` cycles in the MAP units,
with n0 the number of windows of segment 0, L0 the length of its last window
and P = 23 (doc/map.rst). At K = 6,144 (n0 = 12, L0 = 32) that is 439 cycles
from the start to ``map_done``. A block of K = 1,024 or less runs each
sub-block as one segment with windows of 64 steps and one pair every two
cycles, which takes 215 cycles at K = 1,024.

A half-iteration ends at a barrier. The barrier waits for ``map_done`` of
unit 0, and then for tf_ilv and the result writes to be idle for four
consecutive cycles, which covers the pipelines between the MAP outputs and
those idle flags. The barrier and the next start add 10 cycles, so with two
segments a half-iteration lasts ``W n0 + 2 ceil(L0/2) + P + 10`` cycles,
which is ``K/16 + W + P + 10`` when M is even and L0 = W. At K = 6,144
half-iterations follow each other every 449 cycles, and at K = 8,960 every
625.

An interleaved QPP half-iteration with an odd M (K = 8 mod 16) is paced by
tf_ilv, which stalls the units in every cycle that follows an unstalled one.
Its MAP part then takes exactly twice its cycles, and the barrier adds the
same 10. At K = 8,920 (M = 1,115) the natural half-iterations last 623 cycles
and the paced ones 1,236. All other half-iterations run at full rate.

.. list-table::
   :header-rows: 1

   * - K = 6,144, 12 half-iterations (case k6144_cap12, test tf_eng)
     - cycles
   * - ``res_cycles``
     - 5,386
   * - job start to ``res_valid``
     - 5,403
   * - overhead J against 12 x 449
     - 15

The tf_eng test of ``make test`` prints these figures, and tf_eng_cycles
prints those of the cases below. The tail runs before half-iteration 1 and the
hand-over to ``res_valid`` account for the 17 cycles between the first two
rows. Dispatch and load overlap the previous job. In 1.0 the same job took
10,378 cycles (``res_cycles``).

.. list-table::
   :header-rows: 1

   * - case of tf_eng_cycles, 12 half-iterations
     - half-iteration (cycles)
     - ``res_cycles``
   * - k6144_cap12
     - 449
     - 5,387
   * - k8960_cap12
     - 625
     - 7,499
   * - k8920_qpp_paced (odd M)
     - 623 natural, 1,236 paced
     - 11,152
   * - k1032_qpp_paced (odd M)
     - 130 natural, 250 paced
     - 2,277

The k8960_cap12 job waits 74 cycles before its half-iteration 2 for the
release of the copy that the previous job holds, which the testbench delays
at random. It takes 7,590 cycles from its start to ``res_valid``, 91 more than
its ``res_cycles``, which leave out the wait. At K = 1,032 the barrier and
the next start add 9 cycles after a natural and 8 after a paced
half-iteration. The fifth case, k1000_short_paced (CCSDS, a short sub-block
with odd M), takes 3,933 cycles against 3,954 of the cycle model in
doc/scheduler.rst.

Let t2 be the cycle in which half-iteration 2 of a job would start, and tr
the cycle of the release of the copy held for the job before it on the same
engine. A half-iteration that waits for the copy starts two cycles after the
release, so the job ends ``max(0, tr + 2 - t2)`` cycles later than the sum of
its half-iterations. Those cycles are not counted in its ``res_cycles``.
tf_itc raises ``res_release_wait`` in each of them, and tf_out adds them to
the cycles of the job whose results held the copy (doc/output.rst), so that
the queue of that job is charged for them. tf_out takes a result in the cycle
of ``res_valid`` unless it is still reading the result of another engine or
holds two jobs, and then releases it at most ``ceil(M / 2) + 5`` cycles later
when the job exports its LLRs and ``ceil(M / 8) + 5`` cycles later when it
does not. At K = 6,144 that is 389 cycles with export, against a first
half-iteration of 449 cycles for the next job, so a result that tf_out takes
at once costs the next job no wait. In the tf_eng tests tf_out is played by
the testbench with its own release delays.

No logic of the engine outside tf_itc depends on the half-iteration length.
The scheduler charges a half-iteration ``K/16 + C`` cycles, and the charge
matches the half-iterations above when C is ``W + P + 10 = 65``.

Stall and barrier
-----------------

The stall of the engine is the stall request of tf_ilv delayed by one
register, because it gates all flops of the eight units. tf_ilv keeps room in
its write FIFOs for the extra cycle. The MAP outputs are passed to tf_ilv only
in unstalled cycles, and the read pipeline of the engine holds its registers
while stalled.

A half-iteration is started only in an unstalled cycle, and only when its
result copy is not held by tf_out (see below). That wait is the result-buffer
release stall: the units sit idle between two half-iterations rather than
stopping in the middle of one.

Early termination
-----------------

The hard decisions of half-iteration h go to copy ``b xor (h + 1) mod 2``,
with b the first copy of the job. The copy written in h therefore still holds
the decisions of h - 2, the previous pass of the same decoder. Each written
bit is compared with the bit it replaces (the read of the read-modify-write),
and any difference marks the half-iteration unstable. The flag is complete at
the barrier, and stability counts from h = 3.

When the CRC is in use (mode 1 or 3 with a non-zero length), the barrier of h
starts h + 1 at once and the CRC scanner reads copy h in natural order, 16
bits per cycle (8 for the last chunk when K is an odd multiple of 8). The
register is kept left-justified in 24 bits, so any length from 1 to 24 uses
the same feedback tap. The verdict arrives about ``ceil(K/16) + 3`` cycles
after the barrier, always before h + 1 ends. A passing h ends the job with its
results. The speculative h + 1 then runs to its end without effect, because
the MAP units cannot stop mid-run, and the next job starts after it. Without the
CRC the verdict is known at the barrier and no speculative half-iteration is
started.

A job stops at the first passing half-iteration or after its cap. The status
is CRC_FAIL when the CRC is in use and the delivered decisions fail it, and OK
otherwise. ``res_cycles`` counts from the start of half-iteration 1 to the
verdict that ends the job, without the cycles spent waiting for the release of
the copy of the job before (see Half-iteration schedule).

A queue abort is taken at the next barrier (ABORTED, 0 half-iterations, the
cycles so far). The verdict on a QPP pair comes from tf_ilv once the table of
the pair is complete (``ilv_perm_known``, with ``ilv_perm_error`` when the
pair does not permute), which is during half-iteration 1. tf_itc takes it
before any other stop rule, so a job whose pair does not permute ends at the
barrier of half-iteration 1 with TABLE, 0 half-iterations and no result, even
when its CRC passes there. A barrier of a QPP job waits for the verdict, but
the table takes ``ceil(M / 2) + 8`` cycles and half-iteration 1 is longer, so
a job with a good pair never waits and keeps its cycle count.

Result buffer handshake
-----------------------

.. list-table::
   :header-rows: 1

   * - signal
     - rule
   * - res_valid
     - offered only when no earlier result is held, and held with its fields
       until res_ready
   * - res_hard_addr, res_llr_addr
     - read the held copy, data one cycle later (64 hard decisions, or the
       16 LLRs of steps 2p and 2p + 1 of the eight sub-blocks). The LLR
       RAMs are enabled at res_llr_addr for the whole hold, so it must stay
       below 560
   * - res_release
     - one pulse after tf_out has read a result with data (OK or CRC_FAIL).
       The engine ignores a release at any other time, and its checker
       flags it
   * - res_release_wait
     - high in each cycle in which a half-iteration waits for the release,
       which can only be while a result with data is offered or held
   * - eng_slot_busy
     - high from dispatch until the end is taken (no data) or released (data)
   * - eng_slot_started
     - high from the cycle the sequencer takes the job, a few cycles before
       its first half-iteration, until the slot is free again

A result with data holds its copy from ``res_valid`` until ``res_release``.
The next job writes the other copy in its half-iteration 1, so tf_out can read
while the next job runs. Its half-iteration 2 needs the held copy and waits
for the release.

Cancel
------

tf_sch can take back a preloaded job for a preemption. ``eng_cancel_ready`` is
high for a slot whose job is waiting and has not started, when no table load
has been issued for the job and its end is not already decided by a failed
load or an abort of its queue. A cancel wins over a table issue or a start in
the same cycle. The slot is free in that cycle and the job is forgotten
without a report on ``res``. Load and tail words that still arrive for the
free slot are dropped, and a late load end for it is ignored.

Verification
------------

The testbench (``dv/units/eng``) drives the dispatch and load ports from the
vector files of ``dv/model/gen_eng_vectors.py``, serves table reads from a
memory model and plays tf_out with random release delays. It checks these
against the model: each extrinsic of each half-iteration by natural position,
Lp and Ls of each read, the delivered hard decisions and LLRs, the
half-iteration count and the status.

.. list-table::
   :header-rows: 1

   * - test
     - case list
   * - tf_eng
     - ``dv/tests/cases/eng_ci.txt``
   * - tf_eng_long
     - ``dv/tests/cases/eng_long.txt``
   * - tf_eng_limits
     - ``dv/tests/cases/eng_limits.txt``
   * - tf_eng_crc_poly
     - ``dv/tests/cases/eng_crc_poly.txt``
   * - tf_eng_cycles
     - ``dv/tests/cases/eng_cycles.txt``

tf_qm sends only acting values, and the clamps of the iteration cap and the
CRC length in the engine are reached by tf_eng_limits alone. It writes a
queue cap of 0 and CRC lengths of 25 and 31 into the settings snapshot
unchanged, for both codes. tf_eng_crc_poly writes CRC polynomials with
coefficients at and above the length into the snapshot, which only the L low
coefficients may affect. The bound checkers tf_eng_chk and tf_itc_chk assert
lockstep, slot use, the release handshake and the end handshake. tf_eng_chk
also asserts that all eight units ask for the same pair, that both steps of a
request lie inside the sub-block and that lane 1 of a MAP output is never
valid without lane 0. Its cover points count the pairs that straddle two slot
words and the single steps.
