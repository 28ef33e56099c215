# The descriptor queue (8 x 1,578 bits) is 35 RAM tiles, whose read data runs to the job
# port. A lower utilization and density leave the router room around them, as for ksv_acc.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.50

# Repair hold to a 20 ps margin, as for ksv_ntt_store
export HOLD_SLACK_MARGIN = 20
