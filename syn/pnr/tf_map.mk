# Layout of the MAP unit on ASAP7
include $(TF_ROOT)/syn/config.mk

# The two RAMs of the unit are register-file macros, placed by the macro placer
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
