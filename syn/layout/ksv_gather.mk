# The 512-bit beat and element buses run between 49 RAM tiles. A lower utilization and
# density leave the router room around the tiles, to keep detailed routing short.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.50
