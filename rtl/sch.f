rtl/sch/tf_sch_charge.v
rtl/sch/tf_sch_slots.v
rtl/sch/tf_sch_deficit.v
rtl/sch/tf_sch.v
