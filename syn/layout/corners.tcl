# Worst slack of the routed block at each corner, with the reset pins timed
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check limit} {setup max hold min} {
    set slack [worst_slack -corner $corner -$limit]
    set tns [total_negative_slack -corner $corner -$limit]
    puts $report [format "corner %s %s worst_slack %.2f tns %.2f" $corner $check $slack $tns]
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $report "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted_net $name"
}
close $report
