# Repair hold to a 20 ps margin, taken over from ksv_gather and ksv_acc and not tried on
# this unit. The RAM tiles are no reason for it, because ksv_regs, ksv_coef and ksv_out
# also have tiles and pass at 10 ps.
export HOLD_SLACK_MARGIN = 20
