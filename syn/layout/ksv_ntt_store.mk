# The RAM tiles have 50 ps of library hold at the fast corner. Repair to a 20 ps margin, as
# for ksv_gather and ksv_acc, because the SpMV units with tiles that ran without one ended
# below 20 ps at BC or went negative after the reroute.
export HOLD_SLACK_MARGIN = 20
