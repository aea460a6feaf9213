# Layout of the MAP unit on ASAP7
include $(TF_ROOT)/syn/config.mk

# At 40 % utilization and a density of 0.60 the first detailed-route pass
# left 14,623 violations, nearly all pin access on M1 and M2, so the cells
# are spread further.
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.50
export TNS_END_PERCENT = 100
