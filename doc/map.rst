MAP unit design note
====================

tf_map runs one constituent half-iteration over its sub-block of M steps.
Above M = 128 the sub-block is cut into two segments (``ceil(M/2)`` and
``floor(M/2)`` steps), and the unit alternates between them every cycle. Its
beta array, its alpha array and its LLR stage each take one step of one
segment per cycle, so the unit retires one trellis step per cycle once the
pipeline is full. A short sub-block (M up to 128, K up to 1,024) is a single
segment with windows of 64 steps, and the unit idles in every other cycle. The
arithmetic follows the interface specification bit for bit.

The unit is split into four files:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - tf_map
     - settings, head counter, tokens, window buffer, boundary RAM, exported
       vectors
   * - tf_map_acs
     - 16-state add-compare-select array, one instance per direction
   * - tf_map_llr
     - relative metrics, candidates, two max* trees, extrinsic, LLR, decision
   * - tf_maxstar
     - max* with the three corrections, plain or wrapped, combinational or
       in two stages

tf_map_tail, a separate file, computes the tail vector for unit 7.

Schedule
--------

A half-iteration is a sequence of slots of 2W cycles, with W = 32 for two
segments and W = 64 for a short sub-block (W = M when M is below 64). With n0
the number of windows of segment 0 (``ceil(ceil(M/2) / 32)``, or
``ceil(M / 64)`` for a short sub-block), slots 0 to n0 are used. In slot k
the beta array runs window k of both segments backwards from the window end,
straight from the read data. In the same slot the alpha array and the LLR
stage run window k - 1 of both segments forwards, from the window buffer.

Inside a slot, cycle (phase) p belongs to segment ``p mod 2`` and carries
step index ``i = p div 2`` of that segment's window. A window starts at
phase 0 or 1, so a short last window simply ends early. The beta side reads
step ``end - 1 - i`` of its window, and the alpha side takes step
``start + i``.
Segment 1 has the same number of windows as segment 0 or one fewer, and a
segment without a window in some slot idles there. A short sub-block has no
segment 1, and its odd phases idle throughout.

An idle cycle computes on zeros rather than on whatever the registers last
held. When the token of a cycle is not valid, the branch inputs of the ACS and
LLR stages (the s6 registers of the beta side and the s7 registers of the
alpha side) load zeros, and the ACS recursion of that cycle restarts from a
zero vector. A valid step does not use the result of an invalid cycle,
because the recursion of a window starts with an init token and the valid
tokens of a window are contiguous. We do this to keep the slots of the idle
segment on known values. A netlist simulated from X state then sees no X in
the hold logic that neighbouring flops share.

Read requests leave in the beta order and results come out in the alpha
order, both a function of M alone, so all eight units of an engine issue the
same request in the same cycle. For M = 5 (K = 40) the requests are steps
4, 3, 2, 1, 0 at phases 0, 2, 4, 6, 8. With two segments (M of 129 and more)
segment 0 takes the even phases and segment 1 the odd ones, and each starts
from the end of its first window.

The last slot stops after the last alpha step of segment 0, so a
half-iteration takes

``2W n0 + 2 L0 + 23`` cycles from map_start to map_done

with L0 the length of the last window of segment 0. When L0 = W this is
``2W (n0 + 1) + P`` with P = 23. The testbench prints the count of each pass,
and ``python3 dv/run_tests.py map_model`` reports these figures:

.. list-table::
   :header-rows: 1

   * - K
     - M
     - n0, L0
     - cycles
   * - 40
     - 5
     - 1, 5
     - 43
   * - 1,024
     - 128
     - 2, 64
     - 407
   * - 2,512
     - 314
     - 5, 29
     - 401
   * - 6,144
     - 768
     - 12, 32
     - 855
   * - 8,960
     - 1,120
     - 18, 16
     - 1,207

Schedule choice
---------------

The short-block rule comes from an Eb/N0 study of the bit-true model against
full-block floating-point exact Log-MAP (unquantized input, same frames). The
study used K = 1,024, rate 1/3, six iterations, the LTE code, best-fit
correction and scale 16. With 16 segments of 64 steps and windows of 32, the
model needed 0.189 dB more than the reference at FER 1e-2, of which the fixed
point accounts for 0.032 dB. ``dv/model/accuracy.py --point EBN0 --schedules
...`` decodes the same frames with the reference and with any of the schedule
options that accuracy.py lists.

In a first screen, 2,700 frames at 0.9 dB (seeds 501 to 503) went through
each option. The reference made 5 frame errors there, and the former schedule
in floating point made 38. Cycle figures marked (est.) are from the cycle
formula above, for options that were not built. The K = 6,144 column gives
the engine cycles of one job of 12 half-iterations, for which the throughput
target leaves about 10,900.

.. list-table::
   :header-rows: 1

   * - option
     - errors at 0.9 dB
     - K = 1,024 half-iteration
     - K = 6,144 job
   * - 16 segments, windows of 32 (former schedule)
     - 32
     - 215
     - 10,378
   * - windows of 64 in half-iterations 1 and 2 only (128 is the same at
       K = 1,024)
     - 41
     - 279 in the first two (est.)
     - 10,506 (est.)
   * - beta training of 32 steps in half-iterations 1 and 2
     - 34
     - about 340 in the first two (est.)
     - about 11,900 (est.)
   * - alpha and beta training of 32 steps in half-iterations 1 and 2
     - 33
     - about 340 in the first two (est.)
     - about 11,900 (est.)
   * - windows of 64 throughout
     - 20
     - 279 (est.)
     - 11,146 (est.)
   * - 16 segments without windows
     - 20
     - 279 (est.)
     - window buffer of a whole segment
   * - 8 segments on four units, windows of 32
     - 28
     - 343 (est.)
     - needs a four-unit interleaver
   * - one segment per unit, windows of 64 (chosen for M up to 128)
     - 16
     - 407
     - 10,378
   * - one segment per unit, one window of 128
     - 13
     - 535
     - 10,378, window buffer of 128 words

Better first iterations change nothing, because the stored vectors of the
later iterations soon forget how they started. Accuracy is lost at the stored
boundaries of each iteration, and only fewer segments and longer windows
reduce their number. At K = 1,024 the unit has the time for that, and short
sub-blocks therefore run as one segment.

The two finalists were then run at the points that bracket FER 1e-2, and the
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

The reference crosses FER 1e-2 between 0.7 and 0.8 dB, and both options
cross between 0.8 and 0.9 dB. Each bracketing point has at least 100 frame
errors, and each gap is still uncertain by about 0.02 dB. ``make accuracy``
repeats the measurement for the chosen schedule on separate frames, with at
least 100 frame errors of each decoder at each bracketing point, and finds
0.064 dB. Windows of 64 meet the 0.1 dB target with a margin of about
0.04 dB, keep the window buffer at 64 words and take 407 cycles per
half-iteration at K = 1,024. One window of 128 would gain about 0.02 dB for a
buffer of twice the size and 535 cycles.

Pipeline
--------

Control decisions are made once, at the head counter, and travel down as
tokens (one for the beta side, one for the alpha side) through delay
registers. The table gives the cycle of each step relative to the cycle h in
which the read request is on map_read_valid. Stalled cycles do not count.

.. list-table::
   :header-rows: 1

   * - cycle
     - beta side
     - alpha side
   * - h
     - read request
     - token leaves the head
   * - h + 4
     - read data on the ports, registered
     -
   * - h + 5
     - A and A + B formed, boundary RAM read of the init vector
     - window buffer read
   * - h + 6
     - ACS stage 1, window buffer write
     - buffer word registered with A + B, boundary RAM read of the init
       vector
   * - h + 7
     - ACS stage 2
     - ACS stage 1, LLR stage input
   * - h + 8
     - window-start beta in the loop register, boundary store
     - ACS stage 2
   * - h + 9
     -
     - segment-end alpha in the loop register, boundary store
   * - h + 20
     -
     - result on map_out_valid

Each ACS array is a two-register loop. Stage 1 adds the branch metrics to the
source metrics and compares the two wrapped candidates. Both differences are
formed in parallel, and the magnitude needs no negation. Stage 2 adds the
correction to the larger one. A step of one segment sits in stage 1 while the
step of the other segment sits in stage 2, and the two segments rotate through
the loop without meeting. The init vector enters through a multiplexer in
front of stage 1 in the cycle of a window's first step.

The LLR stage takes 13 cycles:

#. the relative metrics,
#. the candidates,
#. four tree levels of two cycles each (the 8-state result leaves after
   level 3 and waits two cycles),
#. the raw extrinsic,
#. the scale product together with ``L = e + A``,
#. the rounding, saturation and decision.

The tree uses tf_maxstar in the two-stage form, which keeps each cycle to one
16-bit carry chain plus a small correction add.

stall is a clock enable for all registers and both RAMs. A start is taken
only in an unstalled cycle while map_busy is low.

Timing
------

``make synth-unit UNIT=tf_map UNIT_FILE_LIST=rtl/map.f`` synthesizes the
unit on ASAP7 with the RAMs on register-file macros. The figures are after
synthesis only, without placement or hold repair:

.. list-table::
   :header-rows: 1

   * - check
     - result
   * - setup at WC, 2,604 ps
     - worst slack 1,275 ps, no failing endpoint
   * - worst setup path
     - boundary RAM read data through the beta init multiplexer into ACS
       stage 1
   * - hold at BC, before hold repair
     - worst slack -5.8 ps on 51 endpoints (reset and macro write data)

Window buffer
-------------

The window buffer holds words of {beta_t+1, A, B, Ls, tag} (248 bits with the
28-bit tag) in a tf_ram_1r1w of 64 words. With two segments, each segment
has 32 words and the segment is the top address bit. A short sub-block has
all 64 words. One buffer per segment is enough, because the direction of the
addresses alternates from window to window. The beta side writes the
word of sequence index i of window k at offset

``k odd: i,  k even: B - 1 - i``

and the alpha side reads step j of window k at

``k odd: L - 1 - j,  k even: B - L + j``

with L the window's length and B the buffer space of the segment (32, or
64 for a short sub-block). In slot k + 1 the beta side then writes to the
address that the alpha side read one cycle before, also when window k + 1 is
the short last one. The last word of a window is written one cycle before the
alpha side needs it at the start of the next slot. These two margins of one
cycle tie the alpha read at h + 5 to the beta write at h + 6, and a change of
the read latency must move both together. The checker asserts that each word
is read once before it is written again.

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

Beta at the start of window k is written in slot k and read in slot k - 1
of the next half-iteration of the same decoder, and the read comes first. The
start of segment 1 is the exception. It is written in slot 0 but read in slot
n0 - 1 (by the last window of segment 0). It therefore alternates between
words 0 and 18, with a parity bit per decoder that flips at each map_done. A
short sub-block uses only word 1 (beta at the start of its second window),
and the alpha word stays unused.

The two vectors that the neighbours take are kept in registers per decoder.
map_beta_out (beta at the start of segment 0) is computed in slot 0 while the
left neighbour still needs the old value late in the half-iteration. The
new vector therefore waits in a pending register and replaces the exported
one at map_done. map_alpha_out (alpha at the end of the last segment) is
written directly when that segment ends, because the right neighbour has
taken it in slot 1. Both inputs, map_alpha_in and map_beta_in, are registered
a cycle before use.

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

Verification
------------

dv/units/map holds two testbenches, both run by run_map.py and listed in
tests.list.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - map_maxstar
     - tf_maxstar in 8-bit, 13-bit wrapped and 15-bit signed builds, plain
       and two-stage, against a behavioural max* written from the correction
       table: every 8-bit pair, every 13-bit wrapped difference, every 15-bit
       difference that keeps the result in range, and the distances around
       22, 24 and 58 from every base
   * - map_model
     - seven configurations of eight units and tf_map_tail against
       dv/model/gen_map_vectors.py, three passes each, random common stall,
       some with a decoder 2 pass of random data between the checked passes
   * - map_model_sweep
     - 45 further configurations: both codes, all corrections, K = 40, 48,
       1,024, 6,144, 8,960, 8,920 (CCSDS) and two random K, low and high
       SNR

The testbench answers reads after four unstalled cycles with the natural
position as tag. It checks each output against the model, checks that each
step comes out once and compares the tail vector. The bound checker
dv/checkers/tf_map_chk.sv asserts these rules:

* the port protocol,
* the frozen state under stall,
* a single use of each boundary RAM port,
* each boundary read returns a vector written in the previous half-iteration
  of the same decoder,
* the write-once read-once rule of the window buffer.
