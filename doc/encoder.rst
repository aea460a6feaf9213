Encoder design note
===================

tf_enc (``rtl/enc/tf_enc.v``) runs encode jobs one at a time. It reads the
information bits of a job through DMA client 3, runs both constituent encoders
eight bits a cycle, and writes the E rate-matched bits packed at the output
address. In table mode the interleaver table streams into encoder 2 and is
checked for being a permutation on the way. In QPP mode ``tf_qpp_check``
judges the pair while the job runs. No write is issued before the verdict, so
a job that ends TABLE writes nothing.

Operation
---------

A job goes through these steps, which overlap where the data allows:

#. The job word is taken and its fields are latched. The QPP check, the QPP
   lane setup, the start division of k0 and the place table of the rate
   matcher start in the next cycle.
#. The input is read as one request of ``ceil(K / 256)`` beats, followed in
   table mode by the table as one request of ``ceil(K / 16)`` beats.
#. Each input beat is written as it arrives. It goes unchanged into the
   natural copy for encoder 1, and shifted to matrix words into the eight
   lane copies (see below).
#. Both encoders then take one group of eight information bits a cycle for
   K / 8 cycles. Encoder 1 reads its group from the natural copy. Encoder 2
   gets the eight positions ``pi(8t)`` to ``pi(8t + 7)`` from the QPP lanes or
   from half a table beat, and lane j reads position ``pi(8t + j)`` from lane
   copy j. Filler bits (position below F) enter both encoders as 0.
#. The parity bits of each encoder are collected into natural words and moved
   to matrix words in the d1 and d2 RAMs. The termination bits of both
   encoders form the twelve tail entries, which are kept in registers.
#. The rate matcher walks the circular buffer from k0 and the packer forms
   output beats. Write requests of up to 1,024 beats are issued once the
   verdict is in. The last beat has strobes on the bytes up to
   ``ceil(E / 8)`` only. The end is offered after the last response.

Matrix words
~~~~~~~~~~~~

The three streams are kept in the coordinates of the 32-column matrix of the
circular buffer, so that the rate matcher can read a column without a corner
turn. Entry k of d0 and d1 sits at place ``y = ND + k`` and entry k of d2 at
``x = y - 1``, which puts the read order of d2 on the same columns as d0 and
d1, as in tf_rr. Word a of a stream holds places 256a to 256a + 255, which
are rows 8a to 8a + 7 of all columns, with place ``c + 32 r`` at bit
``32 (r mod 8) + c``.

Because K is a multiple of 8, ND is 4, 12, 20 or 28, and the move from natural
words to matrix words is a choice among four fixed shifts of two joined words
(``tf_enc_align``). The tail entries always fall into the last row, in columns
28 to 31 (27 to 30 for d2), and are taken from registers. Places outside the
stream, the dummies and the filler places are masked wherever they are read,
so their contents do not matter.

Buffers
~~~~~~~

.. list-table::
   :header-rows: 1

   * - buffer
     - kind
     - words x bits
     - content
   * - natural copy
     - tf_ram_1r1w
     - 35 x 256
     - input in natural order, for encoder 1
   * - lane copies 0 to 7
     - tf_ram_1r1w
     - 8 x 36 x 256
     - d0 in matrix words, one copy per position of an encoder 2 group.
       Lanes 0 and 1 also serve the rate matcher
   * - d1, d2
     - tf_ram_1r1w
     - 2 x 36 x 256
     - parity streams in matrix words
   * - table bitmaps 0 to 7
     - tf_ram_1r1w
     - 8 x 140 x 64
     - entries seen by lane j of the table check
   * - beat FIFO
     - tf_fifo, flops
     - 4 x 257
     - output beats and the last-beat flag

The lane copies cost eight times the input, which is what a group of eight
arbitrary table positions needs for one read per cycle. In QPP mode the eight
positions of a group fall into eight different banks (position mod 8), but we
keep the copies because table mode needs them and one gather path serves both.

Some small arrays are held in flops because several lanes read and write
them in the same cycle. These are the QPP lane registers, the place table of
the rate matcher (16 entries of 6 bits), the three natural words being
collected and the previous words of the three aligners.

Table check
~~~~~~~~~~~

The table check (``tf_enc_table``) marks entry ``pi(8t + j)`` in bitmap j by
read-modify-write, one entry per lane and cycle. The word written in the
previous cycle is forwarded when the next entry of the lane hits it, because
the read of that cycle met the write. An entry of K or more, or a mark that is
already set, is a fault at once. After the last entry the lanes together hold
K marks, and the table is a permutation if and only if their union covers all
positions below K. The verify pass reads the union back, ``ceil(K / 64)``
words, and writes the words to zero behind it. When a job stops early, its
bitmaps are cleared in the background (140 cycles), and a table job that
arrives meanwhile waits for the clear before it takes its first entry.

Rate matching
~~~~~~~~~~~~~

The rate matcher (``tf_enc_match``) walks the circular buffer in chunks. For
R above 8, a chunk is 16 rows of one d0 column, read as two words from lanes
0 and 1, or 8 rows of one column of d1 and d2, read as one word from each and
taken in pairs. A d0 column starts at the word that holds its first row that
is neither dummy nor filler, and a d1/d2 column starts at row 0. For R of 8 or
less, each stream fits one word, and a chunk takes ``floor(16 / R)`` whole d0
columns or ``floor(8 / R)`` d1/d2 column pairs. Each place then finds its
column and row in a table that is built at setup.

A place of a chunk is masked when it is a dummy or a filler, when it lies
before k0 in the first chunk, or when it lies beyond its column or section.
The packer (``tf_enc_pack``) compacts the unmasked bits of a chunk by their
prefix counts, cuts them at E, and gathers them into 32-bit words and then
into beats. Null places are masked rather than skipped, so a chunk yields 0 to
16 bits. After the first lap the walk simply goes on, and repetition needs no
extra logic.

For K = 6,144 (R = 193, ND = 28) a d0 column takes 13 chunks and a d1/d2
column 25 chunks, 1,216 chunks for the 18,444 bits of a lap. For K = 40
(R = 2) a chunk takes eight d0 columns or four d1/d2 column pairs, 12 chunks a
lap.

Cycle count
-----------

The cycle count of an encode job and its bound are given in the interface
specification (Encoder). The main terms are K / 8 cycles of encoding and one
cycle per chunk of the rate matcher. In QPP mode the writes wait for
``tf_qpp_check``, which takes up to about 230 cycles. Small blocks are
therefore bounded by the verdict rather than by the data. In table mode the
verify pass adds ``ceil(K / 64)`` cycles, partly hidden because the rate
matcher fills the beat FIFO meanwhile.

Filler bits shorten the d0 and d1 columns, and chunks that hold few non-null
places lower the rate. With F = 0 a chunk carries at least 8 bits on average.
When nearly all of d0 and d1 is filler the rate drops, worst just above the
narrow case. At K = 256 (R = 9) with F = 248, a lap of 284 bits takes 96
chunks, about 3 bits a chunk.

Synthesis
---------

``make synth-unit UNIT=tf_enc`` gives 70,458 cells and 23,606 um² with 60
macros (44 fakeregfile_64x64 for the 36 x 256 and 35 x 256 arrays, 16
fakeregfile_128x64 for the bitmaps), a worst WC setup slack of +587 ps at
384 MHz, on a path from the write address adder to its output port, and a
BC hold slack of -30 ps before hold repair on inputs that go straight to
macro write data. The lane copies take 32 of the macros. Words of 128 bits
would halve that, at the cost of two cycles per input beat and four lane
reads per d0 chunk.

Errors and aborts
-----------------

The first fault sets the end status, and later ones are ignored.

.. list-table::
   :header-rows: 1

   * - fault
     - end_status
   * - a read beat with status REGION, or a write response REGION
     - WINDOW
   * - a read beat or write response with status BUS
     - BUS
   * - a table entry of K or more, a repeated entry, a union that misses a
       position, or a QPP pair that ``tf_qpp_check`` rejects
     - TABLE
   * - the job's queue in ``qm_abort_mask``
     - ABORTED

A fault stops the encoders and the rate matcher at once, and no further
request is raised. A request that has been shown stays until it is taken. A
request that would first show in the cycle in which the fault or abort is
seen is withdrawn. Read beats still due are taken and dropped, and a write
request already taken gets its remaining beats with zero strobes. The end is
offered, with 0 half-iterations and 0 cycles (``end_used_cycles`` still
counts the cycles of the job), when no read is pending, all writes have their
responses and ``tf_qpp_check`` is idle. A job that has
offered its end keeps its status even if its queue is aborted afterwards.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - job_valid, job_ready, job_word
     - in, out, in
     - 1, 1, 744
     - job from tf_sch
   * - unit_busy
     - out
     - 1
     - high from the cycle after the job is taken until its end is taken
   * - enc_rd_req_*, enc_rd_ready, dma_rd_*
     - both
     - as tf_dma
     - DMA client 3 read port, region WINDOW, queue from the handle
   * - enc_wr_req_*, enc_wr_*, dma_wr_*
     - both
     - as tf_dma
     - DMA client 3 write port, region WINDOW, queue from the handle
   * - end_valid, end_ready, end_handle, end_status, end_half_iterations,
       end_cycles, end_used_cycles
     - out, in, out ...
     - 1, 1, 7, 4, 5, 32, 32
     - end report to tf_end_merge
   * - qm_abort_mask
     - in
     - 8
     - queues whose jobs must stop
