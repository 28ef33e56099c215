# The unit has 4,925 port bits. At 40% its die edge holds about 3,900 pin slots (two tracks
# apart on M4 and M5), and at 12% it holds 7,072.
export CORE_UTILIZATION = 12
