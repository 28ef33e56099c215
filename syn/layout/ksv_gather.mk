# A lower utilization and density leave the router room around the RAM tiles, to keep
# detailed routing short. They were set when 512-bit buses ran between 49 tiles, at the
# earlier configuration of 16 tags and full element width, and are kept for the present 11.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.50

# In a run of that configuration, hold repair after global routing ended at +0.2 ps, mostly
# on the write pins of the cache data RAM, and the reroute of the added buffers then left
# eight endpoints down to -8.8 ps. Repair to a 20 ps margin, so that the reroute keeps hold
# slack positive.
export HOLD_SLACK_MARGIN = 20
