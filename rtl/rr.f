rtl/rr/tf_rr_route.v
rtl/rr/tf_rr_buffer.v
rtl/rr/tf_rr_align.v
rtl/rr/tf_rr_window.v
rtl/rr/tf_rr_pack.v
rtl/rr/tf_rr_fold.v
rtl/rr/tf_rr_fill.v
rtl/rr/tf_rr_tile.v
rtl/rr/tf_rr_drain.v
rtl/rr/tf_rr_job.v
rtl/rr/tf_rr_harq.v
rtl/rr/tf_rr_symbols.v
rtl/rr/tf_rr.v
