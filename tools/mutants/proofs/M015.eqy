# read_first is set in FILL_PLACE before the first read request of every job
# and matters only for a read beat, and tf_dma returns a beat only for an
# accepted request. The wrapper gives the unit that read port. The flag, the
# request state and the wrapper's gate stay unmatched, and the partitions
# that read the flag are merged with the one of rr_rd_req_valid, so the
# proof follows the request from read_enabled to the gate.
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
gold-nomatch u_dut.beat_symbols
gold-nomatch u_dut.read_beat
gold-nomatch u_dut.read_error
gold-nomatch u_dut.read_error_status
gold-nomatch u_dut.fill_fault
gold-nomatch u_dut.read_accept

[partition tf_mutant_proof]
merge /u_dut\.(cmd_job|qm_harq_base)/
merge /(u_dut\.)?(fill_status|fill_state|read_outstanding|drain_take|fill_buffer|rr_rd_ready|fill_beat_valid|symbols_beat_valid|rr_rd_req_valid)/

# partitions that do not reach the flag fall to induction at once, and the
# merged one goes to PDR. The SMT strategy in between proves the multiplier
# of the QPP check, which is the same in both designs, by its terms.
[strategy induction]
use sat
depth 2
timeout 30

[strategy smt]
use sby
engine smtbmc yices
depth 2
xprop off
timeout 60

[strategy pdr]
use sby
engine abc pdr
xprop off
