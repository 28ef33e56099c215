# The unit has 4,925 port bits. At 40% its die edge holds about 3,600 pin positions (two
# tracks apart on M4 and M5), and at 12% about 6,500.
export CORE_UTILIZATION = 12
