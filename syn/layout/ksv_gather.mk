# The 512-bit beat and element buses run between 49 RAM tiles. A lower utilization and
# density leave the router room around the tiles, to keep detailed routing short.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.50

# Hold repair after global routing ends at +0.2 ps, mostly on the write pins of the cache
# data RAM, and the reroute of the added buffers then leaves eight endpoints down to -8.8 ps.
# Repair to a 20 ps margin, so that the reroute keeps hold slack positive.
export HOLD_SLACK_MARGIN = 20
