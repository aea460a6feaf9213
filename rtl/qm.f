rtl/qm/tf_qm_axil.v
rtl/qm/tf_qm_queue.v
rtl/qm/tf_qm_regs.v
rtl/qm/tf_qm_check.v
rtl/qm/tf_qm_fetch.v
rtl/qm/tf_qm_head.v
rtl/qm/tf_qm_cpl.v
rtl/qm/tf_qm.v
