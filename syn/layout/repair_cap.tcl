# Hold buffer cap of the timing repairs
# With no delay outside an input, every flop that takes a port directly needs about its
# clock latency in hold buffers at the fast corner. In a unit with many such ports that
# is more than the repair's default cap of 20% of the instance count, and the repair
# then stops the run (RSZ-0060). Every repair of the step may add up to the instance
# count.
if {[info commands flow_repair_timing] eq ""} {
  rename repair_timing flow_repair_timing
  proc repair_timing {args} {
    if {[lsearch -exact $args -max_buffer_percent] < 0} {
      set args [concat {-max_buffer_percent 100} $args]
    }
    puts "repair_timing $args"
    return [flow_repair_timing {*}$args]
  }
}
