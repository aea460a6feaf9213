[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top tf_fifo_formal tf_fifo.v tf_fifo_formal.sv
prep -top tf_fifo_formal

[files]
../../../rtl/common/tf_fifo.v
tf_fifo_formal.sv
