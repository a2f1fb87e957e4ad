# =============================================================================
# cts_repair.tcl : timing repair after the clock tree
# =============================================================================

# The flow's repair after the clock tree, with a larger buffer allowance.
# Inputs of a unit get the hold budget of a port (interface minimum of
# 80 ps against this unit's own clock insertion), so a unit whose inputs
# mostly enter flops directly needs a hold buffer chain on almost every
# input bit. On the reduced-size units that is more than the resizer's
# default of 20% new buffers, and repair stops with RSZ-0060.
repair_timing_helper -max_buffer_percent 50

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
