# One 400 MHz clock on clk_i in ps. For setup every port has a fifth of the period outside.
set clk_period 2500
set io_fraction 0.2
set io_delay [expr {$clk_period * $io_fraction}]

# A neighbour on clk_i can change an input, or need an output, right at the edge, so the
# hold checks take no delay outside the ports.
set io_delay_min 0

create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $io_delay -clock clk $data_inputs
set_input_delay -min $io_delay_min -clock clk $data_inputs
set_input_delay -max $io_delay -clock clk [get_ports rst_ni]
set_input_delay -min $io_delay_min -clock clk [get_ports rst_ni]
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min $io_delay_min -clock clk [all_outputs]

# RESET SYNCHRONIZER
# The release of rst_ni is asynchronous to clk_i where it enters ksv_rst_sync, so it can
# break recovery or removal at the first stage, and the second stage resolves that. The
# second stage's D is still 0 when the release reaches it, so a release that breaks
# recovery or removal there still captures a steady value. The reset pins of the stages
# are therefore never timed.
set sync_reset_pins [get_pins -quiet -hierarchical -filter {full_name =~ u_rst_sync*} */RESETN]
if {[llength $sync_reset_pins] > 0} {
  set_false_path -to $sync_reset_pins
}

# RESET
# The reset net is unbuffered until placement, so synthesis, floorplan and placement time
# data pins only. The layout flow lifts both exceptions before clock tree synthesis
# (syn/layout/pre_cts.tcl), and KSV_TIME_RESET=1 leaves them out where this file is
# read on a placed database.
if {![info exists ::env(KSV_TIME_RESET)] || !$::env(KSV_TIME_RESET)} {
  set_false_path -from [get_ports rst_ni]
  set async_pins [concat [get_pins -quiet -hierarchical */RESETN] \
                    [get_pins -quiet -hierarchical */SETN]]
  if {[llength $async_pins] > 0} {
    set_false_path -to $async_pins
  }
}
