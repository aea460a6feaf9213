# refill_mask is loaded with refill_start, which also starts refill_stage,
# and is read only while a refill stage is busy, so its reset value cannot be
# seen. The mask, the stages and the values that read the mask stay
# unmatched, so the proof carries them together. M018.v runs the unit with two
# queues, which keeps the partitions few enough to finish in minutes.
[match tf_mutant_proof]
gold-nomatch u_dut.refill_mask
gold-nomatch u_dut.refill_stage
gold-nomatch u_dut.refill_any
gold-nomatch u_dut.deficit_sum
gold-nomatch u_dut.deficit_next

# partitions that do not reach the mutated register fall to induction at
# once, the rest go to PDR
[strategy induction]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
