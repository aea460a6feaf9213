[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang --top tf_sch_progress_formal tf_ram_1r1w.v tf_sch_charge.v tf_sch_slots.v tf_sch_deficit.v tf_sch.v tf_sch_progress_formal.sv +incdir+.
prep -top tf_sch_progress_formal
memory_map
opt_clean
# the estimate read back at an end report is left free
cutpoint w:dut.u_deficit.estimate_read
setundef -anyseq
peepopt
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../../rtl/common/tf_ram_1r1w.v
../../../rtl/sch/tf_sch_charge.v
../../../rtl/sch/tf_sch_slots.v
../../../rtl/sch/tf_sch_deficit.v
../../../rtl/sch/tf_sch.v
../../../rtl/include/tf_defs.vh
tf_sch_progress_formal.sv
