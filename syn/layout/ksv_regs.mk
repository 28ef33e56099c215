# With the 0 ps port minimums the hold repair puts about 5,500 buffers on the register and
# job ports, and at 40% global routing ended with 597 gcells of overflow around the 14 job
# RAM tiles. A lower utilization and density leave the router room, as for ksv_ntt_regs.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.50
