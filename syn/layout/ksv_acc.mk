# The wrapper and the acc_layout testbench build take the configuration from one package
KSV_FILES += $(KSV_LAYOUT)/ksv_acc_layout_pkg.sv

# The 29 RAM tiles of the lane banks and intakes sit on the partial-sum buses. A lower
# utilization and density leave the router room around them, as for ksv_gather.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.50

# The lane banks take writes from flops next to their pins, with 50 ps of library hold at
# the fast corner. Repair to a 20 ps margin, as for ksv_gather.
export HOLD_SLACK_MARGIN = 20

# The CTS step widens the legalizer's window for the clock buffers between the bottom
# macros, and global routing derates the layers less than the platform does and repairs
# setup to 100 ps
export PRE_CTS_TCL          = $(KSV_LAYOUT)/ksv_acc_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KSV_LAYOUT)/ksv_acc_grt.tcl
