# =============================================================================
# unit_timing.tcl : setup slack and worst paths at the slow corner
# =============================================================================

# Placement and repair_design do not depend on the port delays, so the
# current constraint file is read rather than the copy of the flow step.
source $::env(SCRIPTS_DIR)/load.tcl
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/timing.sdc
load_design $::env(TIMING_ODB) timing.sdc

# A floorplan database has no buffering yet, so repair it first
if { [string match "2_*" $::env(TIMING_ODB)] } {
  estimate_parasitics -placement
  repair_design
}
estimate_parasitics -placement

set corner WC
set out    [open $::env(TIMING_REPORT) w]

source [file join [file dirname [info script]] timing_summary.tcl]

puts $out "unit $::env(DESIGN_NAME)"
puts $out "stage $::env(TIMING_ODB)"
puts $out "corner $corner"
puts $out "cells [sta::network_leaf_instance_count]"
write_timing_summary $out $corner [file rootname $::env(TIMING_REPORT)].paths
close $out

# Timing model for the top-level run
# The model is characterized one input port at a time, so on the units with
# tens of thousands of input bits it takes far longer than the summary, and
# it is written last. The summary's path cuts are removed first.
unset_path_exceptions -from [all_inputs -no_clocks]
unset_path_exceptions -to [all_outputs]
write_timing_model -scene $corner -library_name $::env(DESIGN_NAME) -cell_name $::env(DESIGN_NAME) \
  [file rootname $::env(TIMING_REPORT)].lib
