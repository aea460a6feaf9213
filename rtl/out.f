rtl/out/tf_out.v
rtl/out/tf_out_stats.v
