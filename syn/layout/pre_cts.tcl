# Steps of every layout before clock tree synthesis

# RESET TIMING
# Every stage after this one reads the SDC that this stage writes, so lifting the reset
# exceptions here lets the clock tree, the timing repairs and the router see recovery and
# removal. The synchronizer's own reset pins stay untimed, as in the SDC. A run stops if
# any other exception is left, because its hold and recovery figures would then be false.
unset_path_exceptions -from [get_ports rst_ni]
set async_pins [concat [get_pins -quiet -hierarchical */RESETN] \
                  [get_pins -quiet -hierarchical */SETN]]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}
set sync_reset_pins [get_pins -quiet -hierarchical u_rst_sync*/RESETN]
if {[llength $sync_reset_pins] > 0} {
  set_false_path -to $sync_reset_pins
}

set reset_sdc [file join $::env(OBJECTS_DIR) pre_cts.sdc]
write_sdc $reset_sdc
set sdc_file [open $reset_sdc r]
set sdc_text [read $sdc_file]
close $sdc_file
set exceptions [regexp -all {set_false_path} $sdc_text]
set expected [expr {[llength $sync_reset_pins] > 0 ? 1 : 0}]
if {$exceptions != $expected} {
  error "pre_cts.tcl: $exceptions false paths left after lifting the reset exceptions"
}
puts "pre_cts.tcl: reset pins timed, [llength $async_pins] asynchronous pins,\
  [llength $sync_reset_pins] synchronizer pins untimed"

# HOLD BUFFERS
# With no delay outside an input, every flop that takes a port directly needs about its
# clock latency in hold buffers at the fast corner. In a unit with many such ports that
# is more than the repair's default cap of 20% of the instance count, and the repair
# then stops the run (RSZ-0060). The cap is raised to the instance count.
rename repair_timing flow_repair_timing
proc repair_timing {args} {
  if {[lsearch -exact $args -max_buffer_percent] < 0} {
    set args [concat {-max_buffer_percent 100} $args]
  }
  puts "repair_timing $args"
  return [flow_repair_timing {*}$args]
}
