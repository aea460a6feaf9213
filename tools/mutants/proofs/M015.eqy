# read_first is set in FILL_PLACE before the first read request of every job
# and matters only for a read beat, and tf_dma returns a beat only for an
# accepted request (a_rd_requested in tf_dma_chk). The wrapper gives the unit
# that read port. The flag, the request state and the wrapper's gate stay
# unmatched, and the partitions that read the flag are merged with the one of
# rr_rd_req_valid, so the proof follows the request from read_enabled to the
# gate.
#
# The QPP check is a black box on both sides, so the proof does not have to
# match its 14 by 14 multiply against an identical copy, which SAT induction
# could not settle. This is sound here. tf_qpp_check.v is not touched by the
# row, every register in it is reset, and in both designs its one instance
# takes the same nets (qpp_start, fill_k, qpp_f1 and qpp_f2, which eqy proves
# equal in their own partitions, and the clock and reset of the wrapper).
# From reset it therefore sees the same inputs in gold and gate and drives
# the same outputs, which is what the shared free outputs of the box stand
# for. Partitions are merged per net rather than per bit, which keeps their
# number to a couple of hundred.
[blackbox]
tf_qpp_check u_dut.u_qpp

[match tf_mutant_proof]
gold-nomatch dut_rst_n
gold-nomatch request_seen
gold-nomatch dut_rd_valid
gold-nomatch dut_rd_ready
gold-nomatch u_dut.dma_rd_valid
gold-nomatch u_dut.rr_rd_ready
gold-nomatch u_dut.read_first
gold-nomatch u_dut.read_enabled
gold-nomatch u_dut.read_shown
gold-nomatch u_dut.read_open
gold-nomatch u_dut.beat_symbols
gold-nomatch u_dut.read_beat
gold-nomatch u_dut.read_error
gold-nomatch u_dut.read_error_status
gold-nomatch u_dut.fill_fault
gold-nomatch u_dut.read_accept

[partition tf_mutant_proof]
# the box is a cell, and eqy_partition crashes on a merge of it
merge /(?!u_dut\.u_qpp$)(.*)/ \1
merge /u_dut\.(cmd_job|qm_harq_base)/
merge /(u_dut\.)?(fill_status|fill_state|read_outstanding|drain_take|fill_buffer|rr_rd_ready|fill_beat_valid|symbols_beat_valid|rr_rd_req_valid)/

# partitions that do not reach the flag fall to induction at once, and the
# merged one goes to PDR
[strategy induction]
use sat
depth 2
timeout 30

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 600
