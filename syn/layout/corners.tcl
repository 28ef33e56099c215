# Worst slack of the routed block at each corner, with the reset pins timed
set report_path $::env(REPORTS_DIR)/6_corners.rpt
file delete -force $report_path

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

# SLACK PER CORNER
# worst_slack and total_negative_slack include recovery in -max and removal in -min, so
# the setup and hold lines cover the reset pins too. The recovery and removal lines take
# one path per reset pin to give those checks on their own.
set path_count [expr {[llength $async_pins] + 1}]
foreach corner $::env(CORNERS) {
  foreach {check limit} {setup max hold min} {
    set slack [worst_slack -corner $corner -$limit]
    set tns [total_negative_slack -corner $corner -$limit]
    puts $report [format "corner %s %s worst_slack %.2f tns %.2f" $corner $check $slack $tns]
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
