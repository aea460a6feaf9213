rtl/dma/tf_dma_arb.v
rtl/dma/tf_dma_check.v
rtl/dma/tf_dma_split.v
rtl/dma/tf_dma_intake.v
rtl/dma/tf_dma_rbuf.v
rtl/dma/tf_dma_wbuf.v
rtl/dma/tf_dma_read.v
rtl/dma/tf_dma_write.v
rtl/dma/tf_dma_busy.v
rtl/dma/tf_dma.v
