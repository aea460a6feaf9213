rtl/out/tf_out_stats.v
