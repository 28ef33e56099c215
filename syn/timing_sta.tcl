# Post-synthesis timing in OpenSTA alone, on the hierarchical netlist, for a run whose flat
# database does not fit the machine. The sections and the checks are those of timing.tcl.
define_corners $::env(CORNER)
foreach lib $::env(LIB_FILES) {
  read_liberty -corner $::env(CORNER) $lib
}
read_verilog $::env(KSV_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(KSV_SDC)

set report $::env(REPORTS_DIR)/synth_timing.rpt
close [open $report w]

proc section { report title } {
  set out [open $report a]
  puts $out "\n[string repeat = 74]\nPost synthesis $title\n[string repeat - 74]"
  close $out
}

# Leaf instances of the linked design, which is what the flat database holds
section $report "design size"
set instances [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]
set macros [llength [get_cells -hierarchical -filter "ref_name =~ fake*" *]]
set out [open $report a]
puts $out "instances $instances\nmacros $macros"
close $out

section $report "report_tns"
report_tns >> $report
section $report "report_worst_slack"
report_worst_slack -max >> $report
report_worst_slack -min >> $report
# One corner is loaded, and OpenSTA names it in a path report only when there are several
foreach delay {min max} {
  section $report "report_checks -path_delay $delay"
  set out [open $report a]
  puts $out "Corner: $::env(CORNER)"
  close $out
  report_checks -path_delay $delay -format full_clock_expanded >> $report
}

# Five worst setup endpoints, one path each
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
  -format summary > $::env(REPORTS_DIR)/synth_endpoints.rpt
