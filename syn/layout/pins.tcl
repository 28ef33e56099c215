# Pin placement on the floorplan alone, to see that the ports fit the die edge before a
# full layout run. The flow itself places pins after global placement.
source $::env(SCRIPTS_DIR)/load.tcl
erase_non_stage_variables place
load_design 2_floorplan.odb 2_floorplan.sdc

set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set bits [llength [$block getBTerms]]
puts [format "pins: %d port bits, die %.1f x %.1f um" $bits \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]

place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V) \
  {*}[env_var_or_empty PLACE_PINS_ARGS]
puts "pins: placed"
