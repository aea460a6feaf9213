-f rtl/common.f
-f rtl/dma.f
-f rtl/qm.f
-f rtl/rr.f
-f rtl/eng.f
-f rtl/sch.f
-f rtl/out.f
-f rtl/enc.f
-f rtl/dmp.f
rtl/top/tf_end_merge.v
rtl/top/tf_top.v
