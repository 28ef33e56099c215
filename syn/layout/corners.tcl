# Worst slack of the routed block at each corner, with the reset pins timed
set report_path $::env(REPORTS_DIR)/6_corners.rpt
set sdc_path $::env(REPORTS_DIR)/6_corners.sdc
file delete -force $report_path $sdc_path

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# The report is written under another name and renamed at the end, so a run that stops
# early leaves no report for pnr_check.py to pass.
set partial_path $report_path.partial
set report [open $partial_path w]

# RESET PINS
# Every asynchronous pin of a register must carry a recovery and a removal check, except
# the synchronizer's reset pins (a false path in the SDC) and pins tied to a constant.
set async_pins [all_registers -async_pins]
set sync_pins [get_pins -quiet -hierarchical -filter {full_name =~ u_rst_sync*} */RESETN]
set sync_names [lmap pin $sync_pins {get_full_name $pin}]
set synchronizer 0
set tied 0
foreach pin $async_pins {
  if {[get_full_name $pin] in $sync_names} {
    incr synchronizer
  } elseif {[sta::pin_sim_logic_value $pin] in {0 1}} {
    incr tied
  }
}
puts $report [format "async_pins %d synchronizer %d tied %d" \
  [llength $async_pins] $synchronizer $tied]

# TIMING EXCEPTIONS
# The constraints as timed here are written out and their exceptions counted, as in
# pre_cts.tcl. Without KSV_TIME_RESET=1 the SDC keeps its reset false paths, and the
# recovery and removal figures below would then be false.
write_sdc -no_timestamp $sdc_path
set sdc_file [open $sdc_path r]
set sdc_text [read $sdc_file]
close $sdc_file
set pattern {set_(false_path|multicycle_path|max_delay|min_delay|disable_timing|case_analysis)}
puts $report "exceptions [regexp -all $pattern $sdc_text]"

# SLACK PER CORNER
# worst_slack and total_negative_slack include recovery in -max and removal in -min, so
# the setup and hold lines cover the reset pins too. The recovery and removal lines take
# one path per reset pin to give those checks on their own. A database without
# constraints gives a worst slack of 1e42 and no paths, so the endpoint lines count the
# endpoints that carry a timed path.
set path_count [expr {[llength $async_pins] + 1}]
set endpoint_count [expr {[sta::endpoint_count] + 1}]
foreach corner $::env(CORNERS) {
  foreach {check limit} {setup max hold min} {
    set slack [worst_slack -corner $corner -$limit]
    set tns [total_negative_slack -corner $corner -$limit]
    puts $report [format "corner %s %s worst_slack %.2f tns %.2f" $corner $check $slack $tns]

    set path_ends [find_timing_paths -corner $corner -path_delay $limit \
                     -group_path_count $endpoint_count -endpoint_path_count 1 \
                     -unique_paths_to_endpoint]
    set endpoints [dict create]
    foreach path_end $path_ends {
      dict set endpoints [get_full_name [get_property $path_end endpoint]] 1
    }
    puts $report [format "corner %s %s endpoints %d" $corner $check [dict size $endpoints]]
  }

  foreach {check limit} {recovery max removal min} {
    set checks 0
    set worst {}
    if {[llength $async_pins] > 0} {
      set path_ends [find_timing_paths -corner $corner -path_delay $limit -to $async_pins \
                       -group_path_count $path_count -endpoint_path_count 1 \
                       -unique_paths_to_endpoint]
      foreach path_end $path_ends {
        if {[$path_end check_role] ne $check} {
          continue
        }
        incr checks
        set slack [get_property $path_end slack]
        if {$worst eq {} || $slack < $worst} {
          set worst $slack
        }
      }
    }
    if {$worst eq {}} {
      set worst_text none
    } else {
      set worst_text [format "%.2f" $worst]
    }
    puts $report [format "corner %s %s worst_slack %s checks %d" $corner $check $worst_text $checks]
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
file rename -force $partial_path $report_path
