# Post-synthesis timing of one run, in the sections of the flow's own report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/synth_timing.rpt
close [open $report w]

proc section { report title } {
  set out [open $report a]
  puts $out "\n[string repeat = 74]\nPost synthesis $title\n[string repeat - 74]"
  close $out
}

# The database is flat, so its count checks the one that yosys sums over the hierarchy
section $report "design size"
set macros 0
set insts [[ord::get_db_block] getInsts]
foreach inst $insts {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
set out [open $report a]
puts $out "instances [llength $insts]\nmacros $macros"
close $out

section $report "report_tns"
report_tns >> $report
section $report "report_worst_slack"
report_worst_slack -max >> $report
report_worst_slack -min >> $report
section $report "report_checks -path_delay min"
report_checks -path_delay min -format full_clock_expanded >> $report
section $report "report_checks -path_delay max"
report_checks -path_delay max -format full_clock_expanded >> $report

# Five worst setup endpoints, one path each
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
  -format summary > $::env(REPORTS_DIR)/synth_endpoints.rpt
