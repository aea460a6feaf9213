Rate recovery design note
=========================

tf_rr is the load path. It takes a load command from tf_sch, reads the input
of the job (and its HARQ input) through DMA client 1, de-rate-matches and
combines it into one of two soft buffers, writes the HARQ output, and drains
the three streams into the engine slot. While one buffer drains, the next job
fills the other one. Symbol input (format 2) goes through the shared demapper
on its way into the fill.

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
       tf_rr_route (words and lanes to banks), tf_rr_pack (HARQ output
       beats and store rows) and tf_rr_fold (fold store)
   * - tf_rr_symbols
     - demapper groups out, LLR groups back into 32-byte beats
   * - tf_rr_harq
     - HARQ write requests, data and responses
   * - tf_rr_drain
     - drain into the engine slot, with tf_rr_tile (corner turn)
   * - tf_rr_buffer
     - one soft buffer of 27 banks of 128 x 64 bits

Soft buffer
-----------

A soft buffer holds the three streams in the coordinates of the 32-column
matrix. An entry of stream s has the place x = c + 32 r (column c, row r).
Streams 0 and 1 use x = y, and stream 2 uses x = y - 1 (mod KP), so the three
streams share the matrix coordinates of the circular buffer, and each stream
reads column P[j div R] at the same row.

A RAM word holds eight rows of one column of one stream. Word (s, c, a) holds
rows 8a to 8a + 7 of column c, row 8a + i in byte i (bits ``[8i +: 8]``).
R is at most 281, which gives 36 row groups (a = 0 to 35) and 1,152 words
per stream. Each stream has nine banks of 128 words of 64 bits, and bank b of
stream s is bank 9 s + b of the buffer. We split the row group as
a = 9 t + u (t from 0 to 3, u from 0 to 8) and the column as c = 8 q + p, and
place word (s, c, a) in bank (p - u) mod 9 of stream s, at address
32 q + 8 t + p, which is ``{c[4:3], t, c[2:0]}``. In one bank, q, t and p fix
u, so no two words share an address, and all 128 addresses are in use at
R = 281. The pair (t, u) of each row group comes from a 36-entry constant table
in ``tf_rr_place.vh``, and the bank is a 4-bit subtraction that adds 9 when it
goes negative, so there is no divider.

The skew by u spreads each access of the fill and of the drain over distinct
banks of each stream:

.. list-table:: Accesses and their banks
   :header-rows: 1

   * - access
     - words of one stream
     - banks of that stream
   * - circular-buffer window, stream 0
     - (c, a) to (c, a + 3), a a multiple of 4
     - four, because u to u + 3 differ modulo 9
   * - circular-buffer window, streams 1 and 2
     - (c, a) and (c, a + 1), a even
     - two, because u and u + 1 differ modulo 9
   * - natural window (format 1)
     - eight consecutive x, so eight consecutive columns modulo 32, in one or
       two rows
     - eight, see below
   * - tile load of the drain
     - (8 q + p, a) for p = 0 to 7
     - eight, because the p differ at one u

Eight consecutive x cover each p once. Within one row group the bank is
(p - u) mod 9 for all of them. Where the run crosses from row 8a + 7 to row
8a + 8, the h entries at the end of the first row take banks p - u for
p = 8 - h to 7, and the others take p - u - 1 for p = 0 to 7 - h. The two
runs sit next to each other modulo 9 and leave one bank unused, so they do
not meet. For example,
columns 28 to 31 of row 7 and columns 0 to 3 of row 8 go to banks 4, 5, 6, 7
and 8, 0, 1, 2.

Rows R and beyond of the last row group are part of a word but hold no entry.
The fill writes them as 0 when it does not read the word and as read
otherwise, and they are not read. At R = 281 these are bytes 1 to 7 of the
words of row group 35.

No entry is kept beside the banks. Entry y = 0 of stream 2 sits at
x = KP - 1 (column 31 of the last row) like any other entry. It is a dummy,
because ND = KP - (K + 4) is 4 mod 8 and so always 4, 12, 20 or 28, and the
fill treats it as a null position. The drain starts at y = ND and does not
read it.

Null positions hold no data that is read. The first lap writes them as
0 so that the HARQ output pass reads 0 there, and the drain replaces d0 and
d1 below F with +127.

.. list-table:: Size
   :header-rows: 1

   * -
     - one buffer
     - both buffers
   * - banks of 128 x 64 bits (one fakeregfile_128x64 each)
     - 27
     - 54
   * - bits
     - 221,184
     - 442,368
   * - bits holding entries at K = 8,960
     - 215,808
     - 431,616

``tf_ram_1r1w`` with ``WIDTH = 64`` and ``DEPTH = 128`` maps each bank onto one
fakeregfile_128x64, and a bank can read one word and write another in each
cycle.

.. list-table:: tf_rr_buffer ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk, rst_n
     - in
     - 1, 1
     - clock and reset (the banks have no reset)
   * - read_enable, read_address
     - in
     - 27, 27 x 7
     - read of bank 9 s + b, data the next cycle
   * - read_data
     - out
     - 27 x 64
     - word read, held until the next read of the bank
   * - write_enable, write_address, write_data
     - in
     - 27, 27 x 7, 27 x 64
     - whole-word write

The fill and the drain drive these six groups, and tf_rr gives each buffer the
ports of its current owner.

Fill
----

The fill runs as a sequence of passes over windows. A window is either 32
rows of one column of stream 0 (32 positions of w), or 16 rows of one column
of streams 1 and 2 (32 positions), or eight natural positions of all three
streams (24 bytes). A circular-buffer window starts at a row that is a
multiple of its height and does not cross a column. It therefore covers up
to four whole words of stream 0 or up to two of each of streams 1 and 2, and
no word belongs to two windows of one lap. The window generator derives rows, columns and positions from counters
and the column permutation of the job, and the start column of k0 comes from
a five-step binary search (j div R without a divider).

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
       least one lap so that all positions are initialized. A fold job (see
       Fold store) runs one lap of windows and then folds the rest of E in
       the store
   * - write-back
     - fold jobs
     - one lap from the k0 window that writes the sums of the store into the
       soft buffer and streams the HARQ output, so no output lap follows
   * - HARQ output
     - formats 0 and 2, modes combine and store, when E plus the lanes of the
       k0 window before k0 exceeds the non-null positions
     - one extra lap from the k0 window that reads the buffer for the HARQ
       output
   * - natural HARQ load
     - format 1, mode combine
     - writes the 3 (K + 4) HARQ input bytes
   * - natural fill
     - format 1
     - one saturating add per byte, HARQ output streamed

The fill pipeline has four stages and 32 lanes, and it moves whole words. The
issue stage waits until the byte aligner holds the window's bytes and the HARQ
write FIFO has room for all beats in flight. Stage a spreads the compacted
input bytes onto the non-null lanes (a prefix count per lane), and
tf_rr_route gives the words of the window their banks and addresses and reads
them. Stage b takes the old byte of each lane out of its word, does the
saturating add and builds each word of the window anew. Stage c writes the
words whole and hands the lane bytes to the HARQ output packer in lane order,
so the HARQ output does not depend on the word layout.

.. list-table:: Lanes and words of a window
   :header-rows: 1

   * - window
     - lane l
     - words read or written
     - banks per stream
   * - stream 0
     - row 32 i + l, byte l mod 8 of word l div 8
     - 1 to 4
     - 1 to 4
   * - streams 1 and 2
     - stream 1 + (l mod 2), row 16 i + l div 2, byte (l div 2) mod 8 of word
       l div 16
     - 2 or 4
     - 1 or 2
   * - natural
     - lane 3 n + s is stream s of position n, byte r mod 8 of a separate
       word
     - 24
     - 8

The window generator adds the words to each circular-buffer window. It gives
the permuted column c, the first row group a (row / 8), its t and u from the
table, and which of its words exist. For a natural window, tf_rr_route
looks up t and u of the row group of each lane in the same table.
``tf_rr_place.vh`` holds the table (row group a to t and u) and the functions
for the bank ((c[2:0] - u) mod 9) and the address (``{c[4:3], t, c[2:0]}``),
which the window generator, tf_rr_route and tf_rr_tile share.

.. list-table:: tf_rr_route ports (combinational, in stage a)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - natural
     - in
     - 1
     - the window is a natural window
   * - word_valid
     - in
     - 8
     - word j of stream 0 at bit j, word j of stream s = 1, 2 at bit
       2 s + 2 + j, circular-buffer windows
   * - word_column, word_turn
     - in
     - 5, 6
     - column c, and t and u of word 0 (word j is j row groups on)
   * - lane_valid, lane_x
     - in
     - 24, 24 x 14
     - natural lanes, lane 3 n + s, with x = 32 r + c
   * - bank_enable, bank_address
     - out
     - 27, 27 x 7
     - the word of each bank
   * - bank_source
     - out
     - 27 x 3
     - word j (circular buffer) or position n (natural) that the bank serves
   * - bank_byte
     - out
     - 27 x 3
     - byte r mod 8 of the natural lane that the bank serves
   * - word_bank, lane_bank
     - out
     - 8 x 4, 24 x 4
     - bank within its stream of every word (circular buffer) and of every
       natural lane, for the old bytes in stage b

tf_rr_fill and tf_rr_drain drive the soft buffer with the six port groups of
tf_rr_buffer, and no port carries a special entry.

A window takes one cycle. A lap takes 32 ceil(R / 32) + 32 ceil(R / 16)
windows, and the natural fill ceil((K + 4) / 8) windows. Word j of a
circular-buffer window exists only when the window has more than 8 j rows.

A circular-buffer window reads its words in the fill lap of a combining job,
in each lap after the first, and in the HARQ output lap. The HARQ load lap
and the first fill lap of a job that does not combine write all bytes of
their words without a read. A valid lane takes its new value. A null lane, a
lane before k0, a lane after the last E value and a row past R take 0, which
is the initial value of the buffer. When the window reads, each byte that no
add touches is written back as read, except that null lanes are written as 0
in all laps. Positions before k0 in the first lap and after the last E value
therefore keep their old value unchanged (a HARQ input of -128 stays -128).

A natural window always reads its 24 words, because each word takes one byte
and the other seven belong to other rows. Stage b replaces byte r mod 8 and
keeps the rest. The add uses the byte read when the job combines and 0
otherwise, because the natural HARQ load replaces the byte without an add.

The adds of one position happen in the order of m, lap after lap, which is the
only order that the saturation can see.

A word is read in stage a and written in stage c two cycles later, and the
next read of the same word must come at least three cycles after the first.
In a circular-buffer pass the next read of a word is one lap later, at least
64 windows on (K = 40, one window per column and part). In a natural pass a
word is touched by each fourth window, which reaches the next row of the same
column. The worst case is therefore four cycles, one more than needed.
Between passes the pipeline empties. Because of the same distances,
tf_rr_route does not read and write one address of a bank in the same cycle.

Some windows worked through:

* k0 in mid-column. With K = 6,144 (R = 193) and k0 = 423, k0 falls in the
  stream 0 part, column P[2], row 37. The k0 window holds rows 32 to 63, words
  a = 4 to 7, and its first lane is 5. In the first lap lanes 0 to 4 are
  written as 0 (no combine) or written back as read (combine). The lap wraps to
  this window, and the second lap, if E goes on, reads the four words and adds
  to lanes 0 to 4 first. In the part of streams 1 and 2 the first lane can be as
  far as 31. With first lane 30, rows 16 i to 16 i + 14 of both streams are
  skipped and only row 16 i + 15 of each stream takes a value in the first
  lap. The first word of each stream then lies wholly before k0 and the second
  partly, and both follow the same rule.
* Last partial column. At R = 193 the last window of a column holds row 192
  only, so it covers one word (a = 24) whose bytes 1 to 7 lie past R. At
  R = 281 the last window of stream 0 holds rows 256 to 280 (words 32 to 35),
  that of streams 1 and 2 rows 272 to 280 (words 34 and 35), and word 35
  carries one row.
* E over three laps. At K = 40 without filler, Ncb = 192 and 132 positions are
  non-null. With E = 300 from k0 = 0, the first lap adds 132 values without
  reading and loads them into store rows 0 to 4. The fold then adds the other
  168 values to rows 0 to 4 (32, 32, 32, 32 and 4 values) and to rows 0 and
  1 (32 and 4 values), and the write-back lap of 64 windows puts the sums
  into the soft buffer.
* K = 8,960 with filler. R = 281 and KP = 8,992 fill all 1,152 words of every
  stream, every bank address is in use, and the last window of each column
  covers word 35. Filler entries of d0 and d1 are null positions
  (x < ND + F) and are written as 0 like the dummies.
* K = 40. R = 2 gives one row group per column. Each word carries two rows
  and six bytes past R, and each window covers one word per stream.
* Symbol input. The packed LLR beats of tf_rr_symbols go through the same
  aligner and the same windows as format 0, so the word layout does not see
  the demapper. The fill is bound by the demapper and the DMA rate (see
  Throughput).

The read stream is strictly in request order. The HARQ input request (when
combining) comes first, and then the input in requests of at most 1,024
beats. The aligner
pulls only the beats of the current pass, so one aligner serves both and no
local beat buffer is needed. Symbol beats bypass the aligner and go to the
demapper, and the aligner pulls the packed LLR beats in their place.

HARQ output
-----------

The k0 window holds up to 31 positions before k0 (its first lane), which
the first lap of the fill skips and a second lap would fill. When E plus the
first lane does not exceed the number of non-null positions, no add comes
back to the k0 window, every add happens in the first lap and the output is
streamed from it. The first lane counts null positions too, so the rule can
take an extra lap that was not needed, but never skips one that was. For
example, a rate 1/3 job at K = 6,144 with E = 18,444 and k0 = 0 has a first
lane of 0 and streams its output. The lap starts at the k0
window s0, and the output goes out as up to three write requests:

* [s0 rounded down to 32, Ncb),
* [0, s0 rounded down),
* the first beat again, for the bytes below s0.

The strobes cover the bytes written and no others. When E plus 31 exceeds the
non-null positions, an extra lap reads the buffer after the last add. Format 1
writes 3 (K + 4) bytes in one request with a partial last beat.

A QPP job whose pair is not a permutation writes no HARQ output, because the
engine will end it with TABLE. ``tf_qpp_check`` starts on the pair as soon as
the command is taken, and a pass with HARQ output waits for the verdict before
it pushes its first write request. The check takes a few hundred cycles
(217 to 230 in ``rr_k6144``), and a store job whose output streams from its
only lap can start up to that much later. A combining job reads its HARQ
input lap first and does not wait. For a pair that is not a permutation, the
passes run without output and the extra output lap is skipped. The load still
completes, and the engine ends the job with TABLE. A check still running for
an abandoned job is allowed to finish, and its verdict is ignored.

A table-mode job is not checked here. Its table is checked by the table loader
of the engine, which runs in parallel with the fill, and the engine reports
the outcome per slot on ``eng_table_known`` and ``eng_table_ok``. A pass with
HARQ output of a table-mode job waits for ``eng_table_known`` of its engine
slot (registered once in tf_rr_job) in the same place as a QPP job waits for
its verdict, and a table that is not usable (TABLE, or a failed table read) is
treated as a QPP pair that is not a permutation. The wait is the table load of
that engine, about K / 8 cycles once the table streams (1,354 cycles at
K = 8,960 in the ``tf_ilv`` test). The wait is longer when the engine is still
loading the table of its other slot. The load path waits with it, so a
table-mode job with HARQ output delays the loads of all engines. The engine
takes the job in the cycle in which tf_rr takes its command, and the slot
shows no verdict of an earlier job. The engine does not wait for tf_rr before
it loads a table, so the wait cannot close a loop.

Write requests are pushed before their data, together with their beat count
(for ``wr_last``) and their owner buffer. Responses are matched to the owner
in order, and a buffer's load end waits for every response of its job.

Fold store
----------

A lap of windows takes 64 cycles at K = 40 for 132 values, so repetition
would run far below the input rate. We therefore add the laps after the first
in a store of running sums instead of in the soft buffer. The store holds
index i = (e + h) mod N at byte i mod 32 of row i div 32, where N is the
number of non-null positions and h the number of non-null lanes of the k0
window before k0. Index 0 is then the first non-null lane of the k0 window, and the indices
follow the non-null lanes of one lap of windows from there. The first fill
lap runs as before and also loads the value of every non-null lane, in lane
order, into the store (a second tf_rr_pack compacts the lanes into rows).
Lanes before k0 take their old value, which is the HARQ input or 0.

The fold then takes up to 32 values a cycle from the aligner and adds them
to one row, with a read, a saturating add and a write. A lap of the fold
starts at row 0 and takes 32 values a row up to the row that holds index
N - 1, which takes N mod 32 values when N is not a multiple of 32, and the
next lap starts at row 0 again. Every index therefore gets its adds in the
order of m, with the value of the first lap already in place. A row is read
in cycle t, added in t + 1 and written in t + 2, and the same row comes back
ceil(N / 32) cycles later. When that is less than three (N <= 64, which
takes many filler bits because N >= K + 14), the read waits until the write
has gone, so such a lap takes three cycles. The fold needs no bypass.

After the fold, the write-back lap walks the windows from the k0 window
again. It reads the store rows in order through the aligner, gives each
non-null lane its sum, and writes the words whole without a read, with null
lanes and rows past R as 0. Positions that the fold did not reach keep their
first-lap value, which follows the rules of the first lap. Every position
gets at least one add because E > N, so every sum is within +-127.

A circular-buffer job takes the fold when E > N and N <= 16,384
(``RR_FOLD_MAX`` in ``tf_rr_pass.vh``), which is K <= 5,456 without filler.
Other jobs keep the laps of windows, which near K = 5,456 already take about
30 values a cycle.

The store is 16 banks of 128 x 64 bits (one fakeregfile_128x64 each) in four
sets of four. Row r is in set r[8:7] at address r[6:0], and its bytes 8j to
8j + 7 are in bank 4 r[8:7] + j. The fold and the write-back lap read a whole
row, and the first lap and the fold write a whole row.

.. list-table:: tf_rr_fold ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk, rst_n, stop
     - in
     - 1, 1, 1
     - clock, reset, abandon the job
   * - size
     - in
     - 16
     - N
   * - load_start, load_valid, load_data
     - in
     - 1, 1, 256
     - first-lap rows in order from row 0
   * - fold_start, fold_count
     - in
     - 1, 20
     - begin the fold with the values left after the first lap
   * - fold_done, fold_busy
     - out
     - 1, 1
     - last row written, rows in flight
   * - fold_avail, fold_window
     - in
     - 7, 256
     - bytes held by the aligner, and the next 32
   * - fold_consume, fold_take
     - out
     - 1, 6
     - values taken from the aligner this cycle
   * - back_start, back_valid, back_ready, back_data
     - in, out, in, out
     - 1, 1, 1, 256
     - store rows for the write-back lap, ceil(N / 32) beats

During the write-back pass the aligner takes these rows instead of read
beats, and ``beat_ready`` of the fill stays low.

Symbol input
------------

A format 2 job reads E / 2b symbols of 8 bytes (b bits per dimension, E a
multiple of 2b), four per beat. tf_rr_job divides E / 2 by b without a
divider. It uses a shift for b = 1, 2 and 4, and a multiplication with the
inverse of 3 or 5 modulo 2^19 for b = 3 and 5, which is exact because b
divides E / 2.

Each symbol beat becomes one demapper group with its symbol count (4, or the
rest for the last beat) and the modulation and correction of the job. The
group is held in a register until ``dmp_in_ready``, and the final group
carries ``dmp_in_last``, which ends the demapper grant of tf_rr. Groups go out
only during the fill pass, when the fill takes LLRs. A combining job reads its
HARQ input first, and its symbol beats wait in the read buffer of tf_dma
through the HARQ lap. The job therefore does not hold the demapper while it
cannot take LLRs.

A returned group holds 2b LLRs per symbol, up to 40 bytes. tf_rr_symbols
places it behind the bytes already held in a 96-byte packing register and
takes a group only while at most 56 bytes are held, so ``dmp_out_ready``
comes straight from a register. Full 32-byte beats, and the partial beat
after the group with ``dmp_out_last``, go through a two-entry FIFO to the
aligner of the fill, which then runs as for format 0.

For format 2 the descriptor check bounds neither k0 nor E. A k0 of Ncb or more
is replaced by 0 before the k0 search, as the wrap of the model does, and
E = 0 reads nothing and sends no group.

Drain
-----

The drain sends one load word per cycle. Word w of bank j holds steps 8w to
8w + 7 of sub-block j (M = K / 8), as {d2, d1, d0} per position. Positions
past the sub-block end are sent as 0. The four tail entries follow in one
more cycle on ``load_tail_valid``, which has no ready. Words wait in a
four-entry FIFO for ``load_ready``. Taken in order, the load words walk y from
ND to KP - 1 without a gap, so the drain reads the matrix row by row while the
soft buffer holds it column by column. tf_rr_tile turns it.

Group G = 4 r + q of a stream holds x = 8G to 8G + 7, which are row r and
columns 8q to 8q + 7. The tile has four slots, one per q, and each slot holds
the eight words (p = 0 to 7) of columns 8q to 8q + 7 in one row group, for
each stream. That is one band of eight rows of the matrix, 8 x 32 x 8 bits
per stream and 6,144 bits in all. Group G is byte r mod 8 of the eight words
of slot q. The tile is an array of flops, because a corner turn writes whole
columns and reads rows, and no macro of the PDK has per-column writes.

The loader of the tile reads one slot per cycle, which is the eight words of
each stream at one row group a, in banks (p - u) mod 9 at address
``{q, t, p}``. It rotates the 24 words by u into p order, and the slot takes
them the next cycle. Row group 0 goes into the slots in turn from the slot
q0 = (ND - 1) div 8 of the first group (q0, q0 + 1, ..., 3, 0, ..., q0 - 1).
Each later row group, up to row group ceil(R / 8) - 1, goes into slots 0, 1,
2 and 3 in that order, which is the order in which the drain frees them. A
slot takes row group a + 1 only after the drain has taken its group of row
8a + 7, and the loader waits for that slot before it reads. Keeping the turn
from q0 for every row group would make slot 0 wait behind slot q0 at every
row-group boundary and cost 3 cycles each time (3 (ceil(R / 8) - 1) cycles
per drain when ND is 12, 20 or 28).

A stop drops the read in flight of the loader. The slot it was meant for is
not written, and the next start clears all slots anyway.

The aligner holds two groups of each stream, G and G + 1 (384 bits). A load
word of n positions (8, fewer at the end of a sub-block, 4 for the tail)
starting at y0 uses G = (y0 - 1) div 8 and o = (y0 - 1) mod 8. Position i of
streams 0 and 1 is byte o + 1 + i of the pair, and position i of stream 2 is
byte o + i, because stream 2 is stored at x = y - 1. The next word starts at
y0 + n, which moves G by at most one, and one group per cycle from the tile
keeps the drain at one word per cycle. When G moves, G + 1 becomes G and the
next group is taken from the tile. Group 4R lies past the matrix and reads
as 0. Only the tail word has it as G + 1, and the tail does not use it. A word
is formed and pushed in the same cycle, and only while the FIFO has
room.

Filler and the end of a sub-block are applied at the aligner. d0 and d1 with
k < F are sent as +127, and positions past the sub-block end as 0.

.. list-table:: Drain timing
   :header-rows: 1

   * - step
     - cycle after start
   * - loader reads slot q0
     - 1
   * - slot q0 written, loader reads slot q0 + 1
     - 2
   * - aligner takes group G0
     - 3
   * - aligner takes group G0 + 1
     - 4
   * - first load word enters the FIFO
     - 5
   * - first load word on ``load_valid``
     - 6

The first word leaves two cycles later than a drain that reads the banks
directly, and from then on the drain sends one word per cycle, so the drain
holds the load path for 8 ceil(M / 8) + 3 cycles (the 8 ceil(M / 8) + 1
words and the two cycles of the first tile load). Counted from the start
pulse, the tail is on ``load_tail_valid`` 8 ceil(M / 8) + 6 cycles later
with ``load_ready`` held high, and the testbench checks this count exactly.
The earlier drain on byte-wide banks took 8 ceil(M / 8) + 4 by a count of its
pipeline stages, which was not measured.

A slot is ready in time in steady state. The drain
takes group (8a + 7, q) in some cycle t, the loader reads the slot in t + 1,
the slot holds row group a + 1 in t + 3, and group (8a + 8, q) is four groups
later, no earlier than t + 4, which leaves one cycle to spare.

At K = 40 (R = 2, ND = 20) the matrix is one band. The loader starts at slot
2, loads the four slots once, and the drain sends eight words of five
positions and the tail in 11 cycles. At K = 8,960 (ND = 28) it starts at slot
3 and loads 36 row groups.

.. list-table:: tf_rr_tile ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk, rst_n
     - in
     - 1, 1
     -
   * - start, stop
     - in
     - 1, 1
     - begin a drain (clears the slots), abandon it
   * - first_slot, rows
     - in
     - 2, 9
     - q0 and R (the tile loads ceil(R / 8) row groups)
   * - buf_read_enable, buf_read_address
     - out
     - 27, 27 x 7
     - bank reads of the drained buffer
   * - buf_read_data
     - in
     - 27 x 64
     - words read
   * - group_valid
     - out
     - 1
     - the next group is in the tile (always for group 4R)
   * - group_take
     - in
     - 1
     - the aligner takes the next group
   * - group_data
     - out
     - 3 x 64
     - the next group, eight bytes per stream, 0 for group 4R

The tile counts the groups taken from G0 = q0, and the aligner only asks for
the next one. One tile is enough, because only one buffer drains at a time.
It reads the buffer that the drain owns. tf_rr_drain keeps the word
sequence, the aligner and the FIFO.

Faults, abort and cancel
------------------------

A read beat with status REGION ends the job with HARQ (when it answers the
HARQ input request) or WINDOW, and BUS with BUS. A write response REGION gives
HARQ and BUS gives BUS. A queue in ``qm_abort_mask`` gives ABORTED. The first
fault wins.

A faulted, aborted or cancelled job stops issuing windows at once and is
quiesced. The windows already in stages a to c finish, so each word of the
buffer stays whole, and the next pass starts only once the fill pipeline is
empty. A queue reset in mid-fill reaches tf_rr as ``qm_abort_mask`` and takes
this path. From the cycle after the fault, and for an abort from the cycle in
which the mask is seen, the job shows no new read request or HARQ write
request, even when it is handed to the drain later. A read request already
shown stays up until tf_dma takes it, and the fill leaves its stop state only
when every beat of every read issued has been taken and dropped. Write
requests already queued are completed with zero-strobe beats, and all of the
job's write responses are collected, so the job goes to the drain or to idle
with nothing outstanding.

A format 2 job that has started its reads also closes its demapper grant.
Unless its group with last has gone, it sends one more group of one symbol
with last (the data is whatever the group register holds). It then drops the
returned groups up to the one with ``dmp_out_last``. An aborted or failed job
then gets its load end with its status, without draining. A cancelled job gets
no load end.

The buffer of a stopped job is not drained, and the next job in it does not
depend on what the stopped job left. A circular-buffer job writes every word
it will read in its HARQ load lap or its first fill lap, whole and without a
read. A natural-order job keeps the other seven bytes of each word it writes,
and those belong to positions that it writes itself later or never reads. For
example, when a combining job gets BUS in the middle of its fill lap, the
words up to the fault hold the sum and the rest the HARQ input, no HARQ
output goes out beyond the beats already queued (which complete with zero
strobes), and the job ends with BUS.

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
     - HARQ partition base of each queue, added to the offsets of the
       descriptor
   * - eng_table_known, eng_table_ok
     - in
     - 8, 8
     - table verdict of each engine slot, bit 2 e + s for slot s of engine e

``cmd_ready`` is high while the fill side is idle, and always for a cancel. It
therefore depends on ``cmd_cancel`` combinationally.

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
     - 32 ceil(R / 32) + 32 ceil(R / 16)
     - 640 (budget ceil(Ncb / 16) = 1,158)
   * - one fill lap, measured
     - windows plus input stalls
     - 728 to 769
   * - HARQ load lap (combine)
     - same as a fill lap
     - 730 measured
   * - drain, load path held
     - 8 ceil(M / 8) + 3
     - 771 (budget ceil((K + 4) / 8) = 769)
   * - drain, start to tail with ``load_ready`` high
     - 8 ceil(M / 8) + 6
     - 774 measured (``rr_place_seed1``)

The measured figures come from ``rr_k6144`` (``python3 dv/run_tests.py
rr_k6144``, which shows each pass with ``+passes``), whose DMA model leaves
one cycle in eight without a read beat. Both parts of a lap take up to 32
positions per window, so a lap needs about one read beat per window and
waits for input in the DMA model. Only the column ends keep it above
Ncb / 32 windows (at K = 40 a lap is 64 windows against a budget of 12).

A fold job (see Fold store) spends its laps after the first in the fold,
which takes ceil(N / 32) cycles for each N values with the input at full
rate. With W = 32 ceil(R / 32) + 32 ceil(R / 16) cycles for a lap of windows,
c = 1 for a combining job and V = E - N + h values left after the first lap:

.. list-table:: Fill of a fold job
   :header-rows: 1

   * - part
     - cycles
     - K = 40, E = 2^20 - 1, combine, rv 2
   * - setup, HARQ load lap, first lap
     - about 12 + (1 + c) W plus input stalls
     - 183 (W = 64)
   * - fold
     - ceil(N / 32) floor(V / N) + ceil((V mod N) / 32) plus input stalls
     - 42,410 for V = 1,048,443 (39,714 without stalls)
   * - write-back lap
     - W plus 6
     - 70
   * - whole fill, command to hand-off
     - at most ceil(E / 16) + (2 + c) W + 256
     - 42,663 (bound 65,984)

The measured figures come from ``rr_long_e`` (``make test TESTS=rr_long_e``),
whose testbench fails a job of ``bound=1`` that takes longer than the bound,
and its DMA model leaves one cycle in eight without a read beat. At
K = 40 the fold takes 5 cycles for 132 values (E / 26.4), because the row
that holds index N - 1 takes only N mod 32 = 4 values, and at K = 48 it takes
5 cycles for 156. Per value the fold takes ceil(N / 32) / N cycles for
N > 64 and 3 / N below, at most 1 / 18 (N = 54, K = 40 with 39 filler bits),
below the 1 / 16 of the bound. The fixed part (whole fill less the
fold) was 253 cycles for the job of the table and 208 for the storing job at
K = 48 without a HARQ load lap. After the fill the drain holds the load path
for 8 ceil(M / 8) + 3 cycles (11 at K = 40), so this job holds the load path
for about 42,700 cycles, against about 508,000 with laps of windows.

The fill of one job overlaps the drain of the previous one. With random engine
and DMA backpressure, the K = 6,144 run delivers a job about every 1,000
cycles (load ends 1,009 to 1,089 cycles apart for the first four jobs), and
the load of the first job ends 1,792 cycles after its command. The drain sets
this pace, because with ``load_ready`` low one cycle in four it takes 1,001
to 1,085 cycles from start to tail. For comparison, 850 Mb/s at 384 MHz is
one K = 6,144 job every 2,776 cycles for the whole block. A combining job
reads its HARQ input in a lap of its own before the fill lap (1,478 cycles
for the two in ``rr_k6144``), and a storing job with streamed output may wait
for the QPP verdict.

HARQ combining at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``top_throughput_harq`` (combining jobs of K = 6,144 with E = 18,444 and
k0 = 0, 100-cycle reads) the fill side of tf_rr sets the pace, and the next
job's reads start only when the previous job has left the fill side. We
measured where its cycles go with cycle counters bound into tf_rr for one
run of seed 1, when the test still ran 128 jobs. The counters are not part
of the tree. The table gives the averages per job. The test now runs 64
jobs, and its figure in README.md is of that run.

.. list-table:: Fill side per job in ``top_throughput_harq``, seed 1
   :header-rows: 1

   * - part
     - 16-row windows, output lap
     - 32-row windows, streamed output
   * - HARQ load lap
     - 946 (833 windows, 108 cycles to the first read beat)
     - 754 (641 windows, 108 cycles to the first read beat)
   * - fill lap
     - 838
     - 646
   * - HARQ output lap
     - 838
     - none
   * - setup, pass control, hand-off
     - 19
     - 19
   * - waiting for the next command
     - about 6
     - about 6
   * - load ends apart
     - 2,642
     - 1,418
   * - throughput
     - 875.5 Mb/s
     - 1,605.1 Mb/s

The read channel carries 1,156 beats per job. It took a beat in 43 % of the
cycles before and in 79 % after, and read beats waited 515 and 133 cycles
per job for tf_rr to take them. The other waits were already small. The drain
never waited for ``load_ready`` (the engines are free when their next job
comes), a load end waited one cycle for the HARQ write responses, and no HARQ
write request waited for a QPP verdict, because the check ends during the
HARQ load lap. The write data never held the fill.

Two changes removed the serialization. The output lap existed because the
old rule asked for a margin of 31 positions after E, and E = 18,444 is
exactly the number of non-null positions. The rule now counts only the
positions before k0 in the k0 window (see HARQ output), so this job streams
its output from the fill lap. The HARQ writes of one job then go on while the
fill side hands it to the drain and takes the next command, and the reads of
the next job start without waiting for them. The completion still waits for
the write responses, because the load end does (DR-1 and DR-2 hold as
before). The stream 0 windows grew to 32 rows, which takes the lap from 832
to 640 windows and makes it bound by the read beats.

With a load every 1,418 cycles the block is still paced by the load path
rather than by the four engines (5,386 engine cycles per job, one job every
1,347 cycles). A job whose E reaches back into its k0 window, for example
with repetition, still takes the output lap on the fill side, and the reads
of the next job wait for it.

QPSK symbol input needs four read bytes per LLR, so its fill is bound by the
DMA rate and by the demapper, not by the windows. In ``rr_k6144`` the QPSK job
(8,760 symbols) fills in 3,209 cycles against a testbench demapper that takes
a group in three cycles of four.

Area and timing
---------------

tf_rr must stay within 50,000 um² in ``make synth-unit UNIT=tf_rr``, under the
constraints of the timing note (30 % input and output budgets, no placement),
and both soft buffers with the fold store within 72 macros. They take 70, 54
for the buffers and 16 for the store. The unit run below predates the fold
store and has not been repeated with it. It gives:

.. list-table:: tf_rr in ``make synth-unit UNIT=tf_rr``
   :header-rows: 1

   * - part
     - cells
     - area (um²)
   * - tf_rr as a whole
     - 209,567
     - 40,710.6
   * - 54 fakeregfile_128x64 with their wrappers (27 per buffer)
     - 11,286
     - 16,912.8
   * - tf_rr_fill (with tf_rr_route, tf_rr_window, tf_rr_align, tf_rr_pack)
     - 86,094
     - 9,869.7
   * - tf_rr_drain (with tf_rr_tile)
     - 66,982
     - 8,360.0
   * - of which tf_rr_tile
     - 58,165
     - 7,200.0
   * - tf_rr_harq, tf_rr_job, tf_rr_symbols
     - 35,636
     - 4,726.0
   * - tf_rr itself (buffer owner selects, drain-side job)
     - 9,569
     - 842.1

The worst WC setup path on a data pin has +382.7 ps of slack and runs from
``fill_remaining`` to the ``rr_rd_ready`` output, which the 30 % output budget
limits. The worst register-to-register path, from the job geometry
(``geo_kp``) into the window's ``want_count``, has +630.1 ps. The worst BC
hold slack before hold repair is +1.3 ps, from the registered write words of
stage c to the data pins of the banks. The run took about 12 minutes with a
layout and other builds on the machine. The 32-row stream 0 windows cost
437 um² in the fill (the two more words of stream 0 in tf_rr_route and
stage b) and 61.1 ps on the register-to-register path.

The bank of a circular-buffer word is a 4-bit subtraction from t and u,
which the window generator and the tile loader hold in registers. A natural
window looks up t and u of each of its 24 lanes in stage a, because its lanes
can touch two row groups. That look-up is a 36-entry table of six output
bits. Most of the drain area goes to the 6,144 flops of the tile with their
write enables, the rotation of the 24 loaded words by u and the 32-way group
select. The fill keeps the 27 write words of stage c in 1,728 flops, because a
read data of a bank is held only until its next read.

The word-wide buffer leaves tf_rr_job and tf_rr_symbols unchanged, and their
figures come from separate unit runs:

.. list-table:: tf_rr_job and tf_rr_symbols
   :header-rows: 1

   * - unit
     - cells
     - area (um²)
     - WC setup worst (ps)
     - worst path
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

These two were synthesized with ``NUM_CORES=2 make synth-unit UNIT=<unit>
UNIT_FILE_LIST="rtl/common.f rtl/rr.f"``. The window generator holds the
permuted column in a register, which keeps the 32-way column select off the
path from ``rows`` to the lane prefix counts.

Verification
------------

The testbench ``dv/units/rr/tf_rr_tb.sv`` drives tf_rr with a DMA client model
and four fake engines with random ``load_ready``. The DMA model accepts
requests at random, answers with random latency and gaps, checks regions
against per-queue windows and partitions, and takes an error map for BUS.
``gen_rr_vectors.py`` writes each job and its expected streams and HARQ bytes
from ``tfmodel.rate``. At each load end
the testbench compares the slot's K + 4 entries of d0, d1 and d2 and the
HARQ output bytes (plus 64 bytes after them, which must stay untouched) and
checks that no HARQ write of the job is still unanswered. At the end no read
or write may be open.

For symbol input the testbench contains a demapper model. It checks each
group against the symbol bytes, count, ``last``, modulation and correction of
the job. It answers after a random latency with the LLRs of the demapper of
the model (``tfmodel.demap``), written by the generator, and with random
bytes past the count of the group. A job that stops early may end with one
group of one symbol and ``last``, whose data is not checked. Each job of the
vectors carries a QPP pair, and a job whose pair is not a permutation must
leave its HARQ output area untouched and may issue no write request.

The case list ``dv/tests/cases/rr_ci.txt`` holds random K, E, k0, fillers and
column permutations. It also covers repetition, E below Ncb, combining at
saturation, store, all natural-order modes, abort and cancel mid-fill, BUS, a
window refusal, HARQ read and write refusals, and QPP pairs that are no
permutation. Symbol input of each modulation comes with the same variations,
and with a cancel and an abort before the reads start, E = 0 and k0 beyond
Ncb. ``rr_long.txt`` (test ``rr_long_e``) holds fold jobs at K = 40, 48, 64, 128,
512, 1,024 (1,000 filler bits) and 5,456 (N = 16,380, the largest that fits)
with E up to 2^20 - 1, k0 of redundancy versions 0 to 3 and others, HARQ
combining and storing with inputs at +127 and -128, E = N + 1 and 2N, symbol
input, an abort and a cancel in the middle of a fold, each followed by a job
in the same buffer, filler-heavy jobs down to N = 54, and a job that keeps
the laps of windows (K = 5,464). ``cb_stream_edge`` and ``cb_stream_over`` put E at the edge of the
streamed HARQ output, with five non-null positions before k0 in the k0
window. The first streams its output, and the second needs the extra lap,
because its last add comes back to the k0 window. ``rr_perf.txt`` holds seven jobs at K = 6,144. ``rr_place.txt`` holds
the corners of the word layout:

.. list-table:: Cases of rr_place.txt
   :header-rows: 1

   * - case
     - corner
   * - ``k40_laps``, ``k40_laps_sat``
     - K = 40, E = 300 over three laps, alone and combining at saturation
   * - ``k8960_filler``, ``k8960_wide_filler``
     - K = 8,960 with 37 and 3,000 filler bits, every bank address in use
   * - ``k0_mid_column``, ``k0_deep``
     - k0 = 423 (stream 0 part, row 37 of column P[2]) and k0 30 positions
       into a window of streams 1 and 2
   * - ``k0_late_lane``
     - k0 = 6,003 (row 20 of the last stream 0 column), in the third word
       of its 32-row window, combining over two laps
   * - ``last_partial``
     - K = 6,144, whose last window of each column holds row 192 only
   * - ``nat_nd4`` to ``nat_nd28``, ``cb_nd4``
     - format 1 at K = 6,136, 6,128, 6,120 and 6,144 (ND = 4, 12, 20, 28), and
       format 0 at ND = 4
   * - ``bus_mid_lap``
     - BUS in the middle of the fill lap of a combining job
   * - ``abort_mid_fill``, ``cancel_mid_fill``
     - a queue abort of a format 1 job and a cancel of a format 0 job in
       mid-fill, each followed by two jobs of the other format, so both
       buffers are reused
   * - ``symbols_k8960``
     - symbol input at K = 8,960
   * - ``abort_in_drain``
     - a queue abort 300 cycles into the drain of a K = 6,144 job
       (``action=drainabort``)

A case with ``ready=high`` holds ``load_ready`` high through its drain, and
the testbench then requires the tail exactly 8 ceil(M / 8) + 6 cycles after
the drain's start. ``rr_place_seed1`` and ``rr_place_seed2`` run the list.
``rr_fault_seed1`` runs ``rr_fault.txt``, whose queue aborts land before, at
and after the first read request of a job of three or four 1,024-beat reads
and in its mid-fill, with the DMA model holding at most two reads open
(``+read_limit=2``), and the job behind each abort must be exact.

``dv/checkers/tf_rr_chk.sv`` checks the handshakes, buffer ownership, the
HARQ write accounting, the demapper group handshake and packing bound. The
soft buffer rules are checked as follows.

* No two words of one stream in a circular-buffer window (up to four of
  stream 0), and no two natural lanes of one stream, share a bank
  (``tf_rr_route_chk``).
* A stage-a read of the fill does not hit a word that stage b or c has yet to
  write, which in a natural pass is the distance of four windows between two
  touches of one word (``tf_rr_fill_chk``).
* The drain takes a group only from a slot that holds its row group, and the
  loader reads a slot only after the last group of its previous row group
  was taken (``tf_rr_tile_chk``).
* Once the first word of a drain has gone, the aligner does not wait for a
  group while the word FIFO has room (``tf_rr_drain_chk``).
* No bank is read and written at one address in the same cycle
  (``tf_rr_buffer_chk``).
* The fold reads a store row only when no add or write of that row is in
  flight, and only rows and values below N. The first lap loads exactly N
  values into the store, and a fold starts with at least one value
  (``tf_rr_fold_chk``, ``tf_rr_fill_store_chk``).
