rtl/common/tf_rst_sync.v
rtl/common/tf_fifo.v
rtl/common/tf_ram_macro_1rw.v
rtl/common/tf_ram_macro_1r1w.v
rtl/common/tf_ram_1rw.v
rtl/common/tf_ram_1r1w.v
rtl/common/tf_qpp_check.v
