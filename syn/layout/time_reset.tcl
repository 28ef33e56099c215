# Reset timing from the clock tree on
# Every stage after this one reads the SDC that this stage writes, so lifting the reset
# exceptions here lets the clock tree, the timing repairs and the router see recovery and
# removal. A run stops if an exception is left, because its hold and recovery figures
# would then be false.
unset_path_exceptions -from [get_ports rst_ni]
set async_pins [concat [get_pins -quiet -hierarchical */RESETN] \
                  [get_pins -quiet -hierarchical */SETN]]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}

set reset_sdc [file join $::env(OBJECTS_DIR) time_reset.sdc]
write_sdc $reset_sdc
set sdc_file [open $reset_sdc r]
set sdc_text [read $sdc_file]
close $sdc_file
if {[string first "set_false_path" $sdc_text] >= 0} {
  error "time_reset.tcl: a reset exception is still set after unset_path_exceptions"
}
puts "time_reset.tcl: reset pins timed, [llength $async_pins] asynchronous pins"
