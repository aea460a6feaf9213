rtl/eng/tf_maxstar.v
rtl/eng/tf_map_acs.v
rtl/eng/tf_map_llr.v
rtl/eng/tf_map.v
rtl/eng/tf_map_tail.v
rtl/common/tf_ram_1r1w.v
rtl/common/tf_ram_1rw.v
rtl/common/tf_ram_macro_1r1w.v
rtl/common/tf_ram_macro_1rw.v
