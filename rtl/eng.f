-f rtl/map.f
rtl/eng/tf_ilv_net.v
rtl/eng/tf_ilv_qpp.v
rtl/eng/tf_ilv_table.v
rtl/eng/tf_ilv_load.v
rtl/eng/tf_ilv.v
rtl/eng/tf_itc_crc.v
rtl/eng/tf_itc.v
rtl/eng/tf_eng_slots.v
rtl/eng/tf_eng_result.v
rtl/eng/tf_eng_seq.v
rtl/eng/tf_eng_jobs.v
rtl/eng/tf_eng_array.v
rtl/eng/tf_eng.v
