rtl/dmp/tf_dmp_maxstar.v
rtl/dmp/tf_dmp_fold.v
rtl/dmp/tf_dmp_metric.v
rtl/dmp/tf_dmp_tree.v
rtl/dmp/tf_dmp.v
rtl/dmp/tf_dmp_arb.v
rtl/dmp/tf_dmp_job.v
