# The glue has 1,860 ports and about 150 um2 of cells. At 5% the core edge is long
# enough to hold every pin, where 40% leaves room for fewer than half of them.
export CORE_UTILIZATION = 5
