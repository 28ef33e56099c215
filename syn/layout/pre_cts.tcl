# Steps of every layout before clock tree synthesis

# RESET TIMING
# Every stage after this one reads the SDC that this stage writes, so once the reset
# exceptions are lifted here the repair after clock tree synthesis, the repair after
# global routing and the final report time recovery and removal. The per-corner check
# times them from the SDC itself with KSV_TIME_RESET=1. The synchronizer's own reset pins
# stay untimed, as in the SDC. The run stops if any other exception is left, because its
# hold and recovery figures would then be false.
unset_path_exceptions -from [get_ports rst_ni]
set async_pins [concat [get_pins -quiet -hierarchical */RESETN] \
                  [get_pins -quiet -hierarchical */SETN]]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}
set sync_reset_pins [get_pins -quiet -hierarchical -filter {full_name =~ u_rst_sync*} */RESETN]
if {[llength $sync_reset_pins] > 0} {
  set_false_path -to $sync_reset_pins
}

# EXCEPTION CHECK
set reset_sdc [file join $::env(OBJECTS_DIR) pre_cts.sdc]
write_sdc $reset_sdc
set sdc_file [open $reset_sdc r]
set sdc_text [read $sdc_file]
close $sdc_file
set pattern {set_(false_path|multicycle_path|max_delay|min_delay|disable_timing|case_analysis)}
set exceptions [regexp -all $pattern $sdc_text]
set expected [expr {[llength $sync_reset_pins] > 0 ? 1 : 0}]
if {$exceptions != $expected} {
  error "pre_cts.tcl: $exceptions exceptions left after lifting the reset exceptions"
}
if {$expected} {
  set named [regexp -all -inline {get_pins \{[^\}]*\}} $sdc_text]
  foreach pin $named {
    if {![string match {get_pins \{u_rst_sync*} $pin]} {
      error "pre_cts.tcl: the false path holds $pin, which is not a synchronizer pin"
    }
  }
}
puts "pre_cts.tcl: reset pins timed, [llength $async_pins] asynchronous pins,\
  [llength $sync_reset_pins] synchronizer pins untimed"

source [file join [file dirname [info script]] repair_cap.tcl]
