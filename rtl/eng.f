-f rtl/common.f
rtl/eng/tf_maxstar.v
rtl/eng/tf_map_acs.v
rtl/eng/tf_map_llr.v
rtl/eng/tf_map_tail.v
rtl/eng/tf_map.v
rtl/eng/tf_ilv_net.v
rtl/eng/tf_ilv_qpp.v
rtl/eng/tf_ilv_load.v
rtl/eng/tf_ilv.v
rtl/eng/tf_itc_crc.v
rtl/eng/tf_itc.v
rtl/eng/tf_eng_slots.v
rtl/eng/tf_eng_result.v
rtl/eng/tf_eng.v
