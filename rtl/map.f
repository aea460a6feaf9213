rtl/eng/tf_maxstar.v
rtl/eng/tf_map_acs.v
rtl/eng/tf_map_buffer.v
rtl/eng/tf_map_llr.v
rtl/eng/tf_map.v
rtl/eng/tf_map_tail.v
