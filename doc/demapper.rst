Demapper design note
====================

tf_dmp turns a group of up to four I/Q symbols into their channel LLRs each
cycle, at any modulation from QPSK to 1024-QAM. The eight dimensions of a
group (I and Q of each symbol) run through eight identical pipelines, each a
metric part (``tf_dmp_metric``) followed by a max* tree part (``tf_dmp_tree``).
The settings of a group travel beside its data, which lets groups of
different jobs, modulations and corrections follow each other without a
bubble. The output is bit-exact with the Demapper section of the interface
specification.

Each dimension is computed on the 32-level grid of 1024-QAM. A smaller
modulation uses the middle levels of that grid, which are the same odd
integers, and the trees see the unused levels as the lowest leaf value.

Pipeline
--------

A group accepted at a clock edge leaves the output register eleven edges
later. The stages of one dimension are:

.. list-table::
   :header-rows: 1

   * - stage
     - work
     - registered result
   * - s0
     - input register
     - r (16 bits), s (16 bits), settings
   * - s1
     - two 16 x 8 partial products of s r, nearest level
     - low product (24 bits), high product (24 bits), level index (5 bits)
   * - s2
     - ``t = high + (low >> 8)``
     - t (24 bits signed)
   * - s3
     - odd multiples ``(2c + 1) t`` and ``(2c + 1)^2 s`` for c = 0 ... 15,
       shifts and adds
     - 16 x 29 bits signed, 16 x 26 bits unsigned
   * - s4
     - ``X = 2 a t - a^2 s`` for a = -31, -29 ... 31 and for the nearest
       level, then ``m = X >> 4``
     - 33 metrics of 27 bits
   * - s5
     - ``m_j - m_nearest``, clamped to -512, moved to the levels of the
       modulation
     - 32 leaves of 10 bits
   * - s6 to s9
     - one max* level each (11 bits)
     - tree nodes, finally the two sides of each label bit
   * - output
     - ``sat(M0 - M1, 127)``, byte order, out_count
     - out_llr (320 bits)

The multiples in s3 use the set bits of each constant, so each is a sum of at
most five (t) or six (s) shifted terms. Synthesis builds each sum as a
carry-save tree with one carry-propagate adder. No stage holds more than one
wide adder after its carry-save tree, and a max* stage holds one 12-bit
compare, the correction and an 11-bit add.

The max* order is the one given in the interface specification. The segment
tree folds adjacent pairs. The side trees of label bit i start from the segment
nodes of level i, where the Gray label bit runs 0, 1, 1, 0 over consecutive
blocks, so side 0 first pairs blocks 4q and 4q + 3 and side 1 pairs 4q + 1 and
4q + 2. From then on both fold adjacent pairs. Each label bit passes through
four max* levels on the 32-level grid, and all bits are ready in s9.

Why the narrow widths are exact
-------------------------------

The interface specification runs max* on 32-bit values. The metrics need 27
bits (X is below 2^30 in magnitude for ``|a| <= 31``, ``|t| < 2^23`` and
``s < 2^16``). The LLR depends only on differences of metrics, and max*
commutes with adding a constant, so we subtract the metric of one level from
all of them.

That level is the one nearest to r on the grid, ``(r >> 9) + 16`` kept
inside the levels of the modulation, and its metric is the largest. The
metric difference of neighbouring levels k + 1 and k is
``4 (t - (a_k + 1) s)``. Because r is at most 256 (a_k + 1) and t is the
floor of ``s r / 256``, t is at most ``(a_k + 1) s`` and the step up cannot
be positive. In the same way the step down to k - 1 cannot be positive. X is
concave in a, and therefore no level of the modulation lies above the nearest
one. The shift by four keeps that order.

The relative metrics are then clamped at -512. Take a node of height h whose
value differs between the clamped and the exact tree. Both of its values are
then at most ``-512 + 67 h``, because a max* whose inputs are 58 or more apart
returns the larger one unchanged, and otherwise adds at most 10 to a value
below ``-512 + 67 h + 57``. Each label bit has four levels, which bounds a
changed side value at -244. The side that holds the nearest level is at
least 0 and does not change. When the other side changes, both trees
therefore give a difference of at least 244 and both saturate to the same
LLR. Leaves lie in [-512, 0], nodes in [-512, 40], and the final difference
fits 12 bits.

Levels outside the modulation get the leaf value -512. On the exact tree
they would be minus infinity, and a max* with minus infinity returns the
other input. The lower half of the 32-level tree therefore equals the
16-level tree, and so on down to QPSK. The clamp argument covers these leaves
as well.

The equality was also checked numerically against ``demap.dimension`` of the
model on random r and s over the full input ranges, all modulations and all
correction modes.

Handshake
---------

The whole pipeline advances on one enable, the inverse of a registered skid
flag. ``in_ready`` is that enable, and no ready path runs through the stages.
When the output register is held and a group reaches the end of the
pipeline, the group goes into the skid register and the pipeline stops on the
next cycle. When the output drains, the skid group moves to the output and
the pipeline starts again. Bubbles stay in the pipeline while it is stopped.
They cost nothing while the output is ready.

Rates
-----

While out_ready stays high, the demapper takes four symbols per cycle at
any modulation and delivers 8 b LLRs per cycle, from 8 for QPSK to 40 for
1024-QAM. A demap job writes 32 LLR bytes per 256-bit beat, which makes a
1024-QAM demap job write-bound at 3.2 symbols per cycle. Decode loads with
symbol input are limited by the rate at which tf_rr takes LLRs.

Settings
--------

Bytes of out_llr from out_count up are zero, and symbol slots from in_count
up are demapped and dropped. Modulation codes 5 to 7 are not sent by the
requesters, because the descriptor checks refuse them, and the demapper
treats them as 1024-QAM. Correction code 3 behaves as best fit, as it does
elsewhere in the block.

Synthesis
---------

tf_dmp meets 384 MHz at the WC corner before placement. It is synthesized
with the lane modules kept as separate hierarchy, because ABC did not finish
the flat netlist of about 600,000 gates within an hour:

``make synth-unit UNIT=tf_dmp SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=10000``

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um²)
   * - tf_dmp, total
     - 438,878
     - 52,653
   * - tf_dmp_metric, each of eight
     - 28,282
     - 3,528
   * - tf_dmp_tree, each of eight
     - 24,419
     - 2,784
   * - tf_dmp own logic (input, settings, output, skid)
     - 9,631
     - 1,264

The worst WC setup slack is +1,027.2 ps with no failing endpoint, on the s4
metric adders (from an s3 multiple to an s4 metric). The output stage, the
skid register and the pipeline enable are not among the 50 worst paths.
Hold at BC before hold repair is +3.1 ps, on the reset pins.

Checker
-------

``tf_dmp_chk`` is bound into each tf_dmp. It keeps the accepted groups in
order. For each returned group it checks out_count, out_owner and out_last,
and it checks each valid LLR against the exact natural-log LLR, computed with
real arithmetic from the same input. An LLR that is not saturated must lie
within the accuracy bound of the interface specification, and a saturated one
must point the same way as the exact LLR within that bound. The checker also
asserts the valid/ready rules on both ports.
