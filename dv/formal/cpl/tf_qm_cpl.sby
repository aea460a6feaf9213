[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top tf_qm_cpl_formal tf_fifo.v tf_ram_1r1w.v tf_qm_cpl.v tf_qm_cpl_formal.sv +incdir+.
prep -top tf_qm_cpl_formal
memory_map
opt_clean
setundef -anyseq
peepopt
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../../rtl/common/tf_fifo.v
../../../rtl/common/tf_ram_1r1w.v
../../../rtl/qm/tf_qm_cpl.v
../../../rtl/include/tf_defs.vh
tf_qm_cpl_formal.sv
