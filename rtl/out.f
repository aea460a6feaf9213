rtl/out/tf_out_read.v
rtl/out/tf_out_write.v
rtl/out/tf_out.v
rtl/out/tf_out_stats.v
