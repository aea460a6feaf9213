[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -G LANES=16 -G BANKS=16 -G BANK_WIDTH=4 -G DEPTH=48 -G ROOM=32 -G WIDTH=1 -G STALL_DELAY=1 -G PART=2 --top tf_ilv_net_cut_formal tf_ilv_net.v tf_ilv_net_rank_formal.sv tf_ilv_net_cut_formal.sv
prep -top tf_ilv_net_cut_formal
memory_map
opt -fast
# ranks, proved by net_lanes16_rank
cutpoint w:dut.g_bank*.lane_rank
opt_clean

[files]
../../../rtl/eng/tf_ilv_net.v
tf_ilv_net_rank_formal.sv
tf_ilv_net_cut_formal.sv
tf_ilv_net_harness.svh
tf_ilv_net_fifo_checks.svh
tf_ilv_net_crowd_cover.svh
