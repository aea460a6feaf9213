tf_rr design note
=================

tf_rr is the load path. It takes a load command from tf_sch, reads the job's
input (and its HARQ input) through DMA client 1, de-rate-matches and combines
it into one of two soft buffers, writes the HARQ output, and drains the three
streams into the engine slot. While one buffer drains, the next job fills the
other one. Symbol input (format 2) goes through the shared demapper on its way
into the fill.

.. list-table:: Modules
   :header-rows: 1

   * - module
     - contents
   * - tf_rr
     - command handshake, drain-side job and load end, the two soft buffers
   * - tf_rr_job
     - fill-side job: geometry, k0 search, pass sequence, read requests, HARQ
       write requests, QPP pair check, faults and quiescing
   * - tf_rr_fill
     - fill pipeline, with tf_rr_window (windows), tf_rr_align (byte aligner),
       tf_rr_route (lanes to banks) and tf_rr_pack (HARQ output beats)
   * - tf_rr_symbols
     - demapper groups out, LLR groups back into 32-byte beats
   * - tf_rr_harq
     - HARQ write requests, data and responses
   * - tf_rr_drain
     - drain pipeline into the engine slot
   * - tf_rr_buffer
     - one soft buffer of 48 banks

Soft buffer
-----------

A soft buffer holds the three streams as three sub-blocks of 16 banks with
8-bit entries, 562 entries per bank, which covers KP = 8,992 at K = 8,960. An
entry is addressed by its place x in the 32-column matrix, x = column + 32 row.
Streams 0 and 1 use x = y, and stream 2 uses x = y - 1 (mod KP), so the three
streams share the matrix coordinates of the circular buffer and every stream
reads column P[j div R] at the same row. Entry x sits in bank
(x + x / 32) mod 16 at address x / 16.

With this skew, 16 rows of one column fall in 16 distinct banks, and so do
eight consecutive natural positions, even across a row boundary. Entry y = 0
of stream 2 (x = KP - 1 in the circular buffer, x = -1 in natural order) is
kept in a register beside the banks, because it is the one entry whose two
views disagree on its bank. It is a dummy whenever ND > 0, which is always the
case since K + 4 is 4 mod 8, but the register keeps the rule exact.

Null positions never hold data that anyone reads. The first lap writes them as
0 so that the HARQ output pass reads 0 there, and the drain replaces d0 and
d1 below F with +127.

Fill
----

The fill runs as a sequence of passes over windows. A window is either 16
rows of one column of stream 0 (16 positions of w), or 16 rows of one column
of streams 1 and 2 (32 positions), or eight natural positions of all three
streams (24 bytes). A window never crosses a column, so its lanes always hit
distinct banks. Streams 1 and 2 live in their own 16 banks each, which is why
their windows can be twice as wide. The window generator derives rows, columns
and positions from counters and the job's column permutation, and the start
column of k0 comes from a five-step binary search (j div R without a divider).

.. list-table:: Passes
   :header-rows: 1

   * - pass
     - when
     - what it does
   * - circular-buffer HARQ load
     - formats 0 and 2, mode combine
     - one lap from position 0, writes the HARQ input with null positions as 0
   * - circular-buffer fill
     - formats 0 and 2
     - laps from the window that holds k0 until all E values are added, at
       least one lap so every position is initialized
   * - HARQ output
     - formats 0 and 2, modes combine and store, when E + 31 exceeds the
       non-null positions
     - one extra lap from the k0 window that reads the buffer for the HARQ
       output
   * - natural HARQ load
     - format 1, mode combine
     - writes the 3 (K + 4) HARQ input bytes
   * - natural fill
     - format 1
     - one saturating add per byte, HARQ output streamed

The fill pipeline has four stages and 32 lanes. The issue stage waits until
the byte aligner holds the window's bytes and the HARQ write FIFO has room for
every beat in flight. The next stage spreads the compacted input bytes onto the
non-null lanes (a prefix count per lane) and reads the banks. The third stage
does the saturating add, and the last writes the banks and feeds the HARQ
output packer. A position is read again only one lap later, at least 64
windows on, so the read and write stages never meet on one address. Between
passes the pipeline empties.

The adds of one position happen in the order of m, lap after lap, which is the
only order that the saturation can see. In the first lap, positions of the
k0 window that lie before k0 and positions after the last E value keep their
old value exactly (a HARQ input of -128 stays -128).

The read stream is strictly in request order: the HARQ input request (when
combining) and then the input in requests of at most 1,024 beats. The aligner
pulls only the beats of the current pass, so one aligner serves both and no
local beat buffer is needed. Symbol beats bypass the aligner and go to the
demapper, and the aligner pulls the packed LLR beats in their place.

HARQ output
-----------

When E plus 31 does not exceed the number of non-null positions, every add
happens in the first lap of the fill and the output is streamed from it. The
margin is there because the k0 window can hold up to 31 positions before k0,
which the first lap skips and the second lap fills. The lap starts at the k0
window s0, so the output goes out as up to three write requests: [s0 rounded
down to 32, Ncb), [0, s0 rounded down) and the first beat again for the bytes
below s0. Strobes cover exactly the bytes written.
Otherwise an extra lap reads the buffer after the last add. Format 1 writes
3 (K + 4) bytes in one request with a partial last beat.

A QPP job whose pair is not a permutation writes no HARQ output, because the
engine will end it with TABLE. ``tf_qpp_check`` starts on the pair as soon as
the command is taken, and a pass with HARQ output waits for the verdict before
it pushes its first write request. The check takes a few hundred cycles
(217 to 230 in ``rr_k6144``), so a store job whose output streams from its
only lap can start up to that much later. A combining job reads its HARQ input lap
first and never waits. For a pair that is not a permutation, the passes run
without output and the extra output lap is skipped, so the load still
completes and the engine ends the job with TABLE as before. A check still
running for an abandoned job is let finish, and its verdict is ignored.

A table-mode job is not checked here. Its table is checked by the engine's
table loader, which runs in parallel with the fill, and the engine reports
the outcome per slot on ``eng_table_known`` and ``eng_table_ok``. A pass with
HARQ output of a table-mode job waits for ``eng_table_known`` of its engine
slot (registered once in tf_rr_job) in the same place as a QPP job waits for
its verdict, and a table that is not usable (TABLE, or a failed table read)
is treated as a QPP pair that is not a permutation. The wait is the table
load of that engine, about K / 8 cycles once the table streams (1,354 cycles
at K = 8,960 in the ``tf_ilv`` test), and it is longer when the
engine is still loading the table of its other slot. The load path waits
with it, so a table-mode job with HARQ output delays the loads of every
engine. The engine takes the job in the cycle tf_rr takes its command, so the
slot shows no verdict of an earlier job. The engine never waits for tf_rr
before it loads a table, so the wait cannot close a loop.

Write requests are pushed before their data, together with their beat count
(for ``wr_last``) and their owner buffer. Responses are matched to the owner
in order, and a buffer's load end waits for every response of its job.

Symbol input
------------

A format 2 job reads E / 2b symbols of 8 bytes (b bits per dimension, E a
multiple of 2b), four per beat. tf_rr_job divides E / 2 by b without a divider:
by a shift for b = 1, 2 and 4, and by a multiplication with the inverse of 3
or 5 modulo 2^19 for b = 3 and 5, which is exact because b divides E / 2.

Every symbol beat becomes one demapper group with its symbol count (4, or the
rest for the last beat) and the job's modulation and correction. The group is
held in a register until ``dmp_in_ready``, and the final group carries
``dmp_in_last``, which ends tf_rr's grant of the demapper. Groups go out only
during the fill pass, when the fill takes LLRs. A combining job reads its HARQ
input first, and its symbol beats wait in tf_dma's read buffer through the
HARQ lap, so the job does not hold the demapper while it cannot take LLRs.

A returned group holds 2b LLRs per symbol, up to 40 bytes. tf_rr_symbols
places it behind the bytes already held in a 96-byte packing register and
takes a group only while at most 56 bytes are held, so ``dmp_out_ready``
comes straight from a register. Full 32-byte beats, and the partial beat
after the group with ``dmp_out_last``, go through a two-entry FIFO to the
aligner of the fill, which then runs exactly as for format 0.

For format 2 the descriptor check bounds neither k0 nor E. A k0 of Ncb or more
is replaced by 0 before the k0 search, as the model's wrap does, and E = 0
reads nothing and sends no group.

Drain
-----

The drain reads one load word per cycle: word w of bank j holds steps 8w to
8w + 7 of sub-block j (M = K / 8), as {d2, d1, d0} per position. Positions
past the sub-block end are sent as 0. The four tail entries follow in one
more cycle on ``load_tail_valid``, which has no ready. Words wait in a
four-entry FIFO for ``load_ready``.

Faults, abort and cancel
------------------------

A read beat with status REGION ends the job with HARQ (when it answers the
HARQ input request) or WINDOW, and BUS with BUS. A write response REGION gives
HARQ and BUS gives BUS. A queue in ``qm_abort_mask`` gives ABORTED. The first
fault wins.

A faulted, aborted or cancelled job stops issuing windows and read requests
at once and is quiesced. Its outstanding read beats are taken and dropped,
write requests already queued are completed with zero-strobe beats, and all
of its write responses are collected. A format 2 job that has started its
reads also closes its demapper grant: unless its group with last has gone, it
sends one more group of one symbol with last (the data is whatever the group
register holds), and it drops every returned group up to the one with
``dmp_out_last``. An aborted or failed job then gets its load end with its
status, without draining. A cancelled job gets no load end.

Ports
-----

The load command, the engine load ports and ``qm_abort_mask`` are those of the
architecture document. The DMA client is client 1 with the shapes of the
tf_dma client table.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - rr_rd_req_valid, dma_rd_req_ready, rr_rd_req_queue, rr_rd_req_region,
       rr_rd_req_addr, rr_rd_req_beats
     - out, in, out, out, out, out
     - 1, 1, 3, 1, 40, 12
     - read request
   * - dma_rd_valid, rr_rd_ready, dma_rd_data, dma_rd_last, dma_rd_status
     - in, out, in, in, in
     - 1, 1, 256, 1, 2
     - read data
   * - rr_wr_req_valid, dma_wr_req_ready, rr_wr_req_queue, rr_wr_req_region,
       rr_wr_req_addr, rr_wr_req_beats
     - out, in, out, out, out, out
     - 1, 1, 3, 1, 40, 12
     - write request (always region HARQ)
   * - rr_wr_valid, dma_wr_ready, rr_wr_data, rr_wr_strb, rr_wr_last
     - out, in, out, out, out
     - 1, 1, 256, 32, 1
     - write data
   * - dma_wr_resp_valid, rr_wr_resp_ready, dma_wr_resp_status
     - in, out, in
     - 1, 1, 2
     - write response, ready tied high
   * - load_valid, load_ready, load_tail_valid, load_end_valid
     - out, in, out, out
     - 4 each
     - one bit per engine
   * - load_slot, load_bank, load_word, load_data, load_tail_data,
       load_end_slot, load_end_status
     - out
     - 1, 3, 8, 192, 96, 1, 4
     - shared by the four engines
   * - dmp_in_valid, dmp_in_ready, dmp_in_symbols, dmp_in_count,
       dmp_in_modulation, dmp_in_correction, dmp_in_last
     - out, in, out, out, out, out, out
     - 1, 1, 256, 3, 3, 2, 1
     - demapper group, to the load side of tf_dmp_arb
   * - dmp_out_valid, dmp_out_ready, dmp_out_llr, dmp_out_count,
       dmp_out_last
     - in, out, in, in, in
     - 1, 1, 320, 6, 1
     - demapped LLRs of one group
   * - qm_harq_base
     - in
     - 8 x 40
     - HARQ partition base of each queue, added to the descriptor's offsets
   * - eng_table_known, eng_table_ok
     - in
     - 8, 8
     - table verdict of every engine slot, bit 2 e + s for slot s of engine e

``cmd_ready`` is high while the fill side is idle, and always for a cancel, so
it depends on ``cmd_cancel`` combinationally.

Throughput
----------

.. list-table:: Cycles per job
   :header-rows: 1

   * - part
     - cycles
     - at K = 6,144 (R = 193)
   * - setup
     - about 12
     - about 12
   * - one fill lap, in windows
     - 64 ceil(R / 16)
     - 832 (budget ceil(Ncb / 16) = 1,158)
   * - one fill lap, measured
     - windows plus input stalls
     - 901 to 934
   * - HARQ load lap (combine)
     - same as a fill lap
     - 955 measured
   * - drain
     - 8 ceil(M / 8) + 1
     - 769 (budget ceil((K + 4) / 8) = 769)

The measured figures come from ``rr_k6144`` (``python3 dv/run_tests.py
rr_k6144``, which shows every pass with ``+passes``), whose DMA model leaves
one cycle in eight without a read beat. The stream 0 part of a lap takes 16
positions per window, as many as its banks allow, while the part of streams 1
and 2 takes 32, so the lap as a whole stays below the 16-per-cycle budget even
though a window stops at the end of its column. At K = 6,144 a lap is 832 windows against
1,158, and the lap then waits for input, since the second part needs one read
beat every cycle. Small blocks still lose to the column ends (at K = 40 a lap
is 64 windows against a budget of 12).

Since the fill of one job overlaps the drain of the previous one, the K =
6,144 run delivers a job about every 1,050 cycles with random engine and DMA
backpressure, and the first job's load ends 2,009 cycles after its command.
For comparison, 850 Mb/s at 384 MHz is one K = 6,144 job every 2,776 cycles
for the whole block. A combining job still reads its HARQ input in a lap of
its own before the fill lap (1,870 cycles for the two in ``rr_k6144``), and a
storing job with streamed output may wait for the QPP verdict.

QPSK symbol input needs four read bytes per LLR, so its fill is bound by the
DMA rate and by the demapper, not by the windows. In ``rr_k6144`` the QPSK job
(8,760 symbols) fills in 3,213 cycles against a testbench demapper that takes
a group in three cycles of four.

Timing
------

tf_rr and its new and widened parts were synthesized with ``NUM_CORES=2 make
synth-unit UNIT=<unit> UNIT_FILE_LIST="rtl/common.f rtl/rr.f"``, under the
constraints of the timing note (30 % input and output budgets, no placement).
The soft buffers of tf_rr take 480 fakeregfile_128x64 macros (five per bank),
which make up about 132,000 um² of its area.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um²)
     - WC setup worst (ps)
     - worst path
   * - tf_rr
     - 171,875
     - 154,303
     - +441.5
     - queue of ``cmd_job`` to the HARQ addresses of tf_rr_job
   * - tf_rr_fill
     - 100,419
     - 10,826
     - +163.0
     - ``rows`` to the lane prefix counts of the window generator
   * - tf_rr_job
     - 8,425
     - 1,053
     - +596.2
     - HARQ output address to the write request
   * - tf_rr_symbols
     - 11,677
     - 1,580
     - +978.2
     - ``dmp_in_ready`` to ``beat_ready``

The worst fill path starts at an input of the unit, which tf_rr drives from a
register of tf_rr_job, so the 30 % input budget makes it pessimistic. Before
the permuted column was held in a register of the window generator, the
column select sat on this path and it failed by 132 ps.

Verification
------------

The testbench ``dv/units/rr/tf_rr_tb.sv`` drives tf_rr with a DMA client model
(random request acceptance, random latency and gaps, region checks against
per-queue windows and partitions, an error map for BUS) and four fake
engines with random ``load_ready``. ``gen_rr_vectors.py`` writes each job and
its expected streams and HARQ bytes from ``tfmodel.rate``. At every load end
the testbench compares the slot's K + 4 entries of d0, d1 and d2 and the
HARQ output bytes (plus 64 bytes after them, which must stay untouched) and
checks that no HARQ write of the job is still unanswered. At the end no read
or write may be open.

For symbol input the testbench contains a demapper model. It checks every
group against the job's symbol bytes, count, ``last``, modulation and
correction, and answers after a random latency with the LLRs of the model's
demapper (``tfmodel.demap``), written by the generator, and random bytes past
the group's count. A job that stops early may end with one group of one symbol
and ``last``, whose data is not checked. Every job of the vectors carries a QPP
pair, and a job whose pair is not a permutation must leave its HARQ output
area untouched and may issue no write request.

The case lists are ``dv/tests/cases/rr_ci.txt`` (random K, E, k0, fillers and
column permutations, repetition, E below Ncb, combining at saturation, store,
all natural-order modes, abort and cancel mid-fill, BUS, a window refusal,
HARQ read and write refusals, QPP pairs that are no permutation, and symbol
input of every modulation with the same variations, a cancel and an abort
before the reads start, E = 0 and k0 beyond Ncb)
and ``rr_perf.txt`` (seven jobs at K = 6,144). ``dv/checkers/tf_rr_chk.sv``
checks the handshakes, buffer ownership, the HARQ write accounting, the
demapper group handshake and packing bound, and that the lanes of a bank
access never share a bank.
