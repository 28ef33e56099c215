source [file join [file dirname [info script]] repair_cap.tcl]

# At the platform's 0.25 layer adjustment global routing ended with 5 gcells of overflow
# beside the left bank block and at the left edge, and the router suggested 0.22.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.22
puts "layer adjustment 0.22"

# The hold buffers on the abort and row ports leave those paths at about 0 ps of setup
# after the repair at the flow's 0 ps margin, and routing took one 12 ps below zero. The
# repair after global routing therefore fixes setup to 100 ps.
set ::env(SETUP_SLACK_MARGIN) 100
puts "setup margin 100 ps after global routing"
