# llr_sub_block is cleared when a job is taken in STATE_IDLE and read only in
# later states, so its reset value cannot be seen. It stays unmatched with
# out_state and the row it selects, so the proof carries the state machine
# along with it.
[match tf_mutant_proof]
gold-nomatch u_dut.llr_sub_block
gold-nomatch u_dut.llr_selected_row
gold-nomatch u_dut.out_state

# partitions that do not reach the mutated register fall to induction at
# once, the rest go to PDR
[strategy induction]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
