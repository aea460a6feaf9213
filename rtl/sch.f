rtl/sch/tf_sch.v
