tf_rr design note
=================

tf_rr is the load path. It takes a load command from tf_sch, reads the job's
input (and its HARQ input) through DMA client 1, de-rate-matches and combines
it into one of two soft buffers, writes the HARQ output, and drains the three
streams into the engine slot. While one buffer drains, the next job fills the
other one.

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
rows of one column of stream 0, or 8 rows of one column of streams 1 and 2
(16 positions of w either way), or eight natural positions of all three
streams. A window never crosses a column, so its lanes always hit distinct
banks. The window generator derives rows, columns and positions from counters
and the job's column permutation, and the start column of k0 comes from a
five-step binary search (j div R without a divider).

.. list-table:: Passes
   :header-rows: 1

   * - pass
     - when
     - what it does
   * - circular-buffer HARQ load
     - format 0, mode combine
     - one lap from position 0, writes the HARQ input with null positions as 0
   * - circular-buffer fill
     - format 0
     - laps from the window that holds k0 until all E values are added, at
       least one lap so every position is initialized
   * - HARQ output
     - format 0, modes combine and store, with repetition
     - one extra lap from the k0 window that reads the buffer for the HARQ
       output
   * - natural HARQ load
     - format 1, mode combine
     - writes the 3 (K + 4) HARQ input bytes
   * - natural fill
     - format 1
     - one saturating add per byte, HARQ output streamed

The fill pipeline has four stages. The issue stage waits until the byte
aligner holds the window's bytes and the HARQ write FIFO has room for every
beat in flight. The next stage spreads the compacted input bytes onto the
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
local beat buffer is needed.

HARQ output
-----------

When E plus 15 does not exceed the number of non-null positions, every add
happens in the first lap of the fill and the output is streamed from it. The
lap starts at the k0 window s0, so the output goes out as up to three write
requests: [s0 rounded down to 32, Ncb), [0, s0 rounded down) and the first
beat again for the bytes below s0. Strobes cover exactly the bytes written.
Otherwise an extra lap reads the buffer after the last add. Format 1 writes
3 (K + 4) bytes in one request with a partial last beat.

Write requests are pushed before their data, together with their beat count
(for ``wr_last``) and their owner buffer. Responses are matched to the owner
in order, and a buffer's load end waits for every response of its job.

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
of its write responses are collected. An aborted or failed job then gets its
load end with its status, without draining. A cancelled job gets no load end.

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
   * - qm_harq_base
     - in
     - 8 x 40
     - HARQ partition base of each queue, added to the descriptor's offsets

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
     - about 10
     - about 10
   * - one fill lap
     - 32 ceil(R / 16) + 32 ceil(R / 8)
     - 1,216 (budget ceil(Ncb / 16) = 1,158)
   * - HARQ load lap (combine)
     - same as a fill lap
     - 1,216
   * - drain
     - 8 ceil(M / 8) + 1
     - 769 (budget ceil((K + 4) / 8) = 769)

Because a window stops at the end of its column, a lap takes up to 58 cycles
more than Ncb / 16 (at K = 40 a lap is 64 windows against a budget of 12). Since the
fill of one job overlaps the drain of the previous one, the testbench's
K = 6,144 run delivers a job about every 1,300 cycles with random engine and
DMA backpressure, well inside the 1,927-cycle budget per job. The latency of
a single job is still above the budget by those extra fill cycles, and a
combining job also pays for its HARQ load lap.

Symbol input (format 2) is not built. The bound checker asserts that no load
command with format 2 arrives.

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

The case lists are ``dv/tests/cases/rr_ci.txt`` (random K, E, k0, fillers and
column permutations, repetition, E below Ncb, combining at saturation, store,
all natural-order modes, abort and cancel mid-fill, BUS, a window refusal and
HARQ read and write refusals) and ``rr_perf.txt`` (six jobs at K = 6,144).
``dv/checkers/tf_rr_chk.sv`` checks the handshakes, buffer ownership, the
HARQ write accounting and that the lanes of a bank access never share a bank.
