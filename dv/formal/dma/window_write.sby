[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top tf_dma_window_formal tf_fifo.v tf_ram_1r1w.v tf_dma_arb.v tf_dma_check.v tf_dma_split.v tf_dma_intake.v tf_dma_rbuf.v tf_dma_wbuf.v tf_dma_read.v tf_dma_write.v tf_dma_busy.v tf_dma.v tf_dma_window_engine.sv tf_dma_window_formal.sv +incdir+.
prep -top tf_dma_window_formal
setundef -undriven -anyconst
memory_map
peepopt
opt -fast
techmap t:$shiftx
opt -fast
chformal -remove c:u_read.*
chformal -assert2assume c:*a_pick* c:*a_request* c:*a_stage* c:*a_result*

[files]
../../../rtl/common/tf_fifo.v
../../../rtl/common/tf_ram_1r1w.v
../../../rtl/dma/tf_dma_arb.v
../../../rtl/dma/tf_dma_check.v
../../../rtl/dma/tf_dma_split.v
../../../rtl/dma/tf_dma_intake.v
../../../rtl/dma/tf_dma_rbuf.v
../../../rtl/dma/tf_dma_wbuf.v
../../../rtl/dma/tf_dma_read.v
../../../rtl/dma/tf_dma_write.v
../../../rtl/dma/tf_dma_busy.v
../../../rtl/dma/tf_dma.v
../../../rtl/include/tf_defs.vh
tf_dma_window_engine.sv
tf_dma_window_formal.sv
