MAP unit design note
====================

tf_map runs one constituent half-iteration over its sub-block of M steps and
retires two trellis steps per cycle. Above M = 128 the sub-block is cut into
two segments (``ceil(M/2)`` and ``floor(M/2)`` steps), and the unit alternates
between them every cycle, so each segment advances by one pair of steps every
two cycles. A short sub-block (M up to 128, K up to 1,024) is a single segment
with windows of 64 steps. It takes one pair every two cycles and idles in the
other cycle, which is one step per cycle.

The arithmetic is the radix-2 arithmetic of the interface specification, bit
for bit. A radix-4 step is two radix-2 steps, because adding a constant
commutes with the wrapped max*: ``max*(a + c, b + c) = max*(a, b) + c``. The
first level of the radix-4 tree is therefore the radix-2 compare of the first
step of the pair, and the second level is the radix-2 compare of the second
step. The recursion loop is always radix-4. Beside it, an off-loop radix-2
step gives the vector between the two steps (``metrics_mid``). The LLRs of
both steps come from two copies of the radix-2 LLR stage, and every stored
vector, extrinsic, LLR and hard decision is the same as that of a radix-2
decoder with the same windows. The model vectors of the radix-2 unit
therefore still define every output.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - tf_map
     - settings, head counter, tokens, boundary RAM, exported vectors
   * - tf_map_buffer
     - branch inputs of both arrays, window buffer banks, lane order
   * - tf_map_acs
     - 16-state radix-4 add-compare-select array with the off-loop radix-2
       step, one instance per direction
   * - tf_map_llr
     - relative metrics, candidates, two max* trees, extrinsic, LLR, decision,
       one instance per lane
   * - tf_maxstar
     - max* with the three corrections, plain or wrapped, combinational or
       in two stages

tf_map_tail, a separate file, computes the tail vector for unit 7.

Ports
-----

The control ports, the neighbour vectors and the settings are those of the
radix-2 unit. The read and result ports carry two steps:

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - map_read_valid
     - 1
     - request in this cycle
   * - map_read_pair
     - 1
     - 1 for steps t and t + 1, 0 for step t alone
   * - map_read_segment
     - 1
     - segment of step t
   * - map_read_step
     - 11
     - t, the lower step
   * - map_read_ls, la, lp, tag
     - 16, 18, 16, 56
     - lane 0 (low bits) for step t, lane 1 for step t + 1, four unstalled
       cycles after the request
   * - map_out_valid
     - 2
     - lane 0 for step k, lane 1 for step k + 1
   * - map_out_tag, extrinsic, ls, llr, hard
     - 56, 18, 16, 16, 2
     - per lane, lane 0 in the low bits

Lane 1 of the read data is ignored when map_read_pair is low. A single result
is lane 0 alone, and ``map_out_valid = 2'b10`` never occurs.

Schedule
--------

A half-iteration is a sequence of slots of W cycles, with W = 32 for two
segments and W = 64 for a short sub-block. When M is below 64 the single
window has M steps and the slot has M cycles, rounded up to an even number.
With n0 the number of windows of segment 0 (``ceil(ceil(M/2) / 32)``, or
``ceil(M / 64)`` for a short sub-block), slots 0 to n0 are used. In slot k
the beta array runs window k of both segments backwards from the window end,
straight from the read data. In the same slot the alpha array and the LLR
stages run window k - 1 of both segments forwards, from the window buffer.

Inside a slot, cycle (phase) p belongs to segment ``p mod 2`` and carries pair
``i = p div 2`` of that segment's window. For a window of L steps the beta
side takes steps ``L - 2 - 2i`` and ``L - 1 - 2i``, and the alpha side takes
steps ``2i`` and ``2i + 1``. Both sides take ``ceil(L/2)`` turns. Only the last
window of a segment can have odd length, and it ends each side with a single
step: the beta side with the window's first step, the alpha side with its
last step. A single step is fed to the array as a pair whose second step has
zero branch inputs. Its result is ``metrics_mid``, and the loop result of that
turn is not used.

For M = 5 (K = 40) the requests are pairs (3, 4) and (1, 2) and then step 0
alone, at phases 0, 2 and 4 of slot 0. The results come out as pairs (0, 1)
and (2, 3) and then step 4 alone, at phases 0, 2 and 4 of slot 1 plus the
pipeline delay. With two segments, segment 0 takes the even phases and
segment 1 the odd ones. Segment 1 has the same number of windows as segment 0
or one fewer, and a segment without a window in some slot idles there. A
short sub-block has no segment 1, and its odd phases idle throughout.

Read requests leave in the beta order and results come out in the alpha
order, both a function of M alone, so all eight units of an engine issue the
same request in the same cycle.

An idle cycle computes on zeros rather than on whatever the registers last
held. When the token of a turn is not valid, the branch inputs of both arrays
load zeros, the init vector is zero and the recursion of that turn restarts
from it. The beta vector of an idle LLR lane is forced to zero as well. A
valid step never uses the result of an invalid turn, because the recursion of
a window starts with an init token and the valid tokens of a window are
contiguous. We do this to keep the turns of the idle segment on known values.
A netlist simulated from X state then sees no X in the hold logic that
neighbouring flops share.

The last slot stops after the last turn of segment 0 and the segment 1 phase
beside it, so a half-iteration takes

``W n0 + 2 ceil(L0/2) + 23`` cycles from map_start to map_done

with L0 the length of the last window of segment 0. Each cycle of the
constant costs about 0.2 % of the throughput at K = 6,144. The testbench
prints the count of each pass, and ``python3 dv/units/map/run_map.py ci``
(test map_model) reports these figures:

.. list-table::
   :header-rows: 1

   * - K
     - M
     - W
     - n0, L0
     - cycles
   * - 40
     - 5
     - 6
     - 1, 5
     - 35
   * - 1,024
     - 128
     - 64
     - 2, 64
     - 215
   * - 2,512
     - 314
     - 32
     - 5, 29
     - 213
   * - 6,144
     - 768
     - 32
     - 12, 32
     - 439
   * - 8,920
     - 1,115
     - 32
     - 18, 14
     - 613
   * - 8,960
     - 1,120
     - 32
     - 18, 16
     - 615

Schedule choice
---------------

The windows are those of the radix-2 unit, and the short-block rule comes
from an Eb/N0 study of the bit-true model against full-block floating-point
exact Log-MAP at K = 1,024, rate 1/3, six iterations, the LTE code, best-fit
correction and scale 16. Sixteen segments of 64 steps with windows of 32 lost
0.189 dB against the reference at FER 1e-2. Accuracy is lost at the stored
boundaries of each iteration, and only fewer segments and longer windows
reduce their number, so short sub-blocks run as one segment with windows of
64. ``dv/model/accuracy.py --point EBN0 --schedules ...`` decodes the same
frames with the reference and with any of the schedule options that
accuracy.py lists.

The two finalists were run at the points that bracket FER 1e-2, and the
crossing was interpolated in log FER between them. Each cell gives frame
errors over frames, summed over runs of ``accuracy.py --point`` with these
seeds: 712 and 714 at 0.7 dB, 91, 801, 802 and 812 at 0.8 dB, and 101, 501
to 503, 901 and 911 to 913 at 0.9 dB. Runs 901 and 912 were stopped early for
time and count up to their last full batch.

.. list-table::
   :header-rows: 1

   * - decoder
     - 0.7 dB
     - 0.8 dB
     - 0.9 dB
     - FER 1e-2 at
     - gap
   * - full-block float Log-MAP
     - 129 / 5,000
     - 200 / 20,600
     - 40 / 11,300
     - 0.797 dB
     - reference
   * - one segment, windows of 64 (chosen)
     - 165 / 3,500
     - 162 / 10,000
     - 188 / 28,950
     - 0.853 dB
     - 0.056 dB
   * - one segment, one window of 128
     - not run
     - 143 / 10,000
     - 154 / 30,950
     - 0.834 dB
     - 0.037 dB

``make accuracy`` repeats the measurement for the chosen schedule on separate
frames, with at least 100 frame errors of each decoder at each bracketing
point, and finds 0.064 dB against the 0.1 dB target. One window of 128 would
gain about 0.02 dB for a window buffer of twice the size and a longer
half-iteration. The radix-4 unit keeps the windows, so these figures hold for
it unchanged.

Pipeline
--------

Control decisions are made once, at the head counter, and travel down as
tokens (one for the beta side, one for the alpha side) through delay
registers. The table gives the cycle of each step relative to the cycle h in
which the read request is on map_read_valid. Stalled cycles do not count.
Both arrays enter their loop in the same cycle.

.. list-table::
   :header-rows: 1

   * - cycle
     - beta side
     - alpha side
   * - h
     - read request
     - token leaves the head
   * - h + 3
     -
     - branch banks read
   * - h + 4
     - read data on the ports, A formed, branch banks written, boundary RAM
       read of the init vector
     - branch words ordered into lanes
   * - h + 5
     - branch inputs on the array, init vector registered
     - branch inputs on the array, init vector registered
   * - h + 6
     - array stage 1
     - array stage 1
   * - h + 7
     - array stage 2
     - array stage 2, beta banks read
   * - h + 8
     - pair result and ``metrics_mid``, beta banks written, window-start beta
       stored
     - pair result and ``metrics_mid``, segment-end alpha stored, both LLR
       stages start
   * - h + 21
     -
     - results on map_out_valid

map_done follows one cycle after the results of the last head phase.

Each array is a two-register loop. A pair of one segment sits in stage 1 while
the pair of the other segment sits in stage 2, and the two segments rotate
through the loop without meeting. The array registers the branch inputs and
forms the path metrics of both steps before the loop, and the init vector
comes from a register in tf_map, so neither the read data nor the boundary
RAM nor the neighbour ports reach the loop.

The LLR stage of lane 0 takes step k with alpha_k and beta_k+1, and that of
lane 1 takes step k + 1 with alpha_k+1 (``metrics_mid``) and beta_k+2. Both
start in the same cycle, so the source vector alpha_k waits two cycles in
front of lane 0. Each takes 13 cycles:

#. the relative metrics,
#. the candidates,
#. four tree levels of two cycles each (the 8-state result leaves after
   level 3 and waits two cycles),
#. the raw extrinsic,
#. the scale product together with ``L = e + A``,
#. the rounding, saturation and decision.

The tree uses tf_maxstar in the two-stage form, which keeps each cycle to one
16-bit carry chain plus a small correction add.

stall is a clock enable for all registers and RAMs. A start is taken only in
an unstalled cycle while map_busy is low, and the segment geometry is
computed from map_length in that cycle.

Window buffer
-------------

The window buffer (tf_map_buffer) is four tf_ram_1r1w of 32 words. Two branch banks hold
{A, B, Ls, tag} (54 bits with the 28-bit tag) and two beta banks hold
beta_t+1 of step t (208 bits). Bank 0 of each kind holds the step that the
backward recursion takes first in its turn: the upper step of a pair, or the
single step. Bank 1 holds the lower step of a pair. With two segments, each
segment has 16 words of every bank and the segment is the top address bit. A
short sub-block has all 32.

The beta side writes pair i of window k at row i of both banks, counted from
the window end, and the row sits at address

``k odd: i,  k even: B - 1 - i``

with B the bank space of the segment (16, or 32 for a short sub-block). With
``c = ceil(L/2)``, the alpha side reads its pair j at row ``c - 1 - j`` of bank 0
and at row ``c - 1 - j`` of bank 1 in an even window. In an odd window the
pairs of the two sides are offset by one step, so bank 1 is read one row
lower, at ``c - 2 - j``. In an even window step 2j (lane 0) is the lower step
of a beta pair and comes from bank 1. In an odd window it is the upper one and
comes from bank 0.

For example, in an odd window of L = 5 the beta side writes steps 4 and 3 at
row 0, steps 2 and 1 at row 1, and step 0 at row 2 of bank 0. The alpha side
reads steps 0 (bank 0, row 2) and 1 (bank 1, row 1), then steps 2 (bank 0,
row 1) and 3 (bank 1, row 0), and finally step 4 (bank 0, row 0).

Because rows count from the window end, pair i of window k + 1 takes the
address that the alpha side read for its pair i of window k in the same
phase, whatever the length of window k + 1. The alpha side reads each word
exactly one cycle before the beta side rewrites it: the branch banks are
written at h + 4 and read at h + 3, and the beta banks are written at h + 8
and read at h + 7. The last word of a window is written one cycle before the
alpha side reads it in the next slot. The beta vector of bank 1 is
``metrics_mid`` of the pair at h + 8. The one of bank 0 is the pair's source
vector, which waits two cycles so that both banks keep the same timing. A
change of the read latency must move the reads and writes together. The
checker asserts that each word is read once before it is written again.

Boundary store
--------------

Stored vectors of both decoders sit in a tf_ram_1r1w of 74 words of 208
bits, 37 per decoder. Decoder 2 starts at word 37.

.. list-table::
   :header-rows: 1

   * - word
     - vector
   * - 1 to 17
     - beta at the start of window k of segment 0
   * - 19 to 35
     - beta at the start of window k of segment 1 (word 18 + k)
   * - 0 and 18
     - beta at the start of segment 1, in turn
   * - 36
     - alpha at the end of segment 0

The vectors and the times at which they are written and read are those of the
radix-2 unit. The beta at the start of a window is the pair result of the
window's last beta turn, or ``metrics_mid`` when that turn is a single step.
Likewise the alpha at the end of a segment is the pair result or
``metrics_mid`` of the last alpha turn. Beta at the start of window k is
written in slot k and read in slot k - 1 of the next half-iteration of the
same decoder, and the read comes first. The start of segment 1 is the
exception. It is written in slot 0 but read in slot n0 - 1 (by the last window
of segment 0). It therefore alternates between words 0 and 18, with a parity
bit per decoder that flips at each map_done. A short sub-block uses only word
1 (beta at the start of its second window), and the alpha word stays unused.

The alpha at the start of segment 1 (word 36) is read in the first cycle
after the start and kept in a register until slot 1. Its own turn would fall
in the cycle of the beta read for window 1 of segment 1.

The two vectors that the neighbours take are kept in registers per decoder.
map_beta_out (beta at the start of segment 0) is computed in slot 0 while the
left neighbour still needs the old value late in the half-iteration. The
new vector therefore waits in a pending register and replaces the exported
one at map_done. map_alpha_out (alpha at the end of the last segment) is
written directly when that segment ends, because the right neighbour has
taken it in slot 1. map_alpha_in and map_beta_in go straight into the init
vector registers.

A start with map_first_pass clears both exported vectors of that decoder.
The unit always takes map_beta_in at the end of its last segment. In a first
pass, units 0 to 6 see the uniform vector of their cleared neighbour, and
unit 7 sees the tail vector, because the end of its last segment is the end
of the block. The engine must connect the tail vector to unit 7 in all
passes.

Tail vector
-----------

tf_map_tail latches the tail LLRs at tail_start, starts from the known-state
vector and takes one tail step per cycle, from step n - 1 down to step 0.
tail_valid rises n + 1 cycles after tail_start. Each state follows its single
branch with feedback 0, and the additions wrap at 13 bits like the
recursions.

Timing
------

``make synth-unit UNIT=tf_map`` synthesizes the unit on ASAP7 with the RAMs
on register-file macros (the two branch banks are forced onto macros, the
other RAMs are above the 4,096-bit limit). The figures are after synthesis
only, without placement or hold repair.

.. list-table::
   :header-rows: 1

   * - check
     - result
   * - cells, area
     - 110,384 cells, 16,798.0 um² with 16 macros (budget 23,600 um²)
   * - macros
     - 4 fakeregfile_128x64 (boundary RAM), 10 fakeregfile_32x46 (beta
       banks), 2 fakeregfile_64x64 (branch banks)
   * - area by part
     - LLR stages 3,140.0 and 3,116.1 um², beta array 2,890.0 um², alpha
       array 2,420.0 um², tf_map_buffer with its RAMs 2,251.9 um²
   * - setup at WC, 2,604 ps
     - worst slack 1,106.5 ps, no failing endpoint
   * - worst setup path
     - the code setting (``map_code_r``) through the beta array loop into
       its metric register
   * - hold at BC, before hold repair
     - worst slack -30.0 ps on 507 data endpoints, all on macro write data
       pins (macro hold time of 50 ps): the read data ports into the branch
       banks (-30.0 ps at the 20 ps input minimum), and flops straight into
       the beta banks (-2.0 ps from ``buffer_source_2``, -1.8 ps from the
       beta array's ``metrics_mid``), and -5.8 ps on one reset pin

The run took 5 minutes of wall time with ``NUM_CORES=2`` on a shared
machine, with a peak of 0.7 GB.

Verification
------------

dv/units/map holds the testbenches, run by run_map.py and run_map_acs.py and
listed in tests.list.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - map_maxstar
     - tf_maxstar in 8-bit, 13-bit wrapped and 15-bit signed builds, plain
       and two-stage, against a behavioural max* written from the correction
       table
   * - map_acs
     - tf_map_acs against pairs of radix-2 steps of the model arithmetic
   * - map_model
     - seven configurations of eight units and tf_map_tail against
       dv/model/gen_map_vectors.py, three passes each, random common stall,
       some with a decoder 2 pass of random data between the checked passes
   * - map_model_sweep
     - 45 further configurations: both codes, all corrections, K = 40, 48,
       1,024, 6,144, 8,960, 8,920 (CCSDS) and two random K, low and high
       SNR
   * - map_model_odd
     - odd sub-blocks, odd segments and short windows of one or three steps
       (K = 40, 520, 536, 1,032, 1,048, 8,920)
   * - map_model_stress
     - rail inputs with the largest candidate spreads that the model finds
   * - map_corner_x1_x2
     - inputs steered so that both tree levels see distances 22 and 58, with
       the cover points required

The bound checker dv/checkers/tf_map_chk.sv asserts these rules:

* the port protocol, and that lane 1 of a result is never valid without
  lane 0 and a pair is never requested without map_read_valid,
* the frozen state under stall,
* a single use of each boundary RAM port,
* each boundary read returns a vector written in the previous half-iteration
  of the same decoder,
* the write-once read-once rule of each of the four window buffer banks.

It also counts single steps in each direction and, with best-fit correction,
the turns in which level 1 or level 2 of the radix-4 tree of either array
sees a distance of exactly 22 or 58. It rebuilds the two levels from the
array ports: level 1 is the radix-2 compare of the first step on the source
vector, and level 2 the compare of the second step on ``metrics_mid``. With
``+cover_x1_x2`` (test map_corner_x1_x2) a level that never sees 22 or 58
fails the run.
