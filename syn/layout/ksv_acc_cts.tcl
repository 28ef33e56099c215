# Steps of every unit
source [file join [file dirname [info script]] pre_cts.tcl]

# The macro placer packs the lane banks into two rows along the bottom edge with only their
# halos between them, and CTS puts the leaf buffers of the bottom row into those gaps. The
# nearest free site is then more than the legalizer's default 100 rows away (DPL-0036), so
# the CTS step legalizes over the whole die (the window is in um).
rename detailed_placement flow_detailed_placement
proc detailed_placement {args} {
  if {[lsearch -exact $args -max_displacement] < 0} {
    set args [concat {-max_displacement {500 300}} $args]
  }
  puts "detailed_placement $args"
  return [flow_detailed_placement {*}$args]
}
