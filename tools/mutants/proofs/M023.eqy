# itc_pending_half is written together with itc_pending and read only while
# itc_pending is set, so its reset value cannot be seen. Both stay unmatched,
# with the stop decision, so each partition that reads them carries them
# together.
[match tf_mutant_proof]
gold-nomatch u_dut.itc_pending_half
gold-nomatch u_dut.itc_pending
gold-nomatch u_dut.pending_stop

# partitions that do not reach the mutated register fall to induction at
# once, the rest go to PDR
[strategy induction]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
