rtl/enc/tf_enc_rsc.v
rtl/enc/tf_enc_qpp.v
rtl/enc/tf_enc_align.v
rtl/enc/tf_enc_table.v
rtl/enc/tf_enc_core.v
rtl/enc/tf_enc_match.v
rtl/enc/tf_enc_pack.v
rtl/enc/tf_enc.v
