[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top tf_dma_split_formal tf_dma_split.v tf_dma_split_formal.sv +incdir+.
prep -top tf_dma_split_formal

[files]
../../../rtl/dma/tf_dma_split.v
../../../rtl/include/tf_defs.vh
tf_dma_split_formal.sv
