# Layout of the radix-4 ACS array on ASAP7, the recursion loop that sets the clock
include $(TF_ROOT)/syn/config.mk

# The same spread as tf_map, whose first detailed route at 40 % utilization
# failed on pin access in M1 and M2
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.50
export TNS_END_PERCENT = 100
