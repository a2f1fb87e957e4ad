# =============================================================================
# glue_blackbox.tcl : empty the units of tmb_top for the glue run
# =============================================================================

# yosys-slang refuses to black-box a module with type parameters, so the
# units are elaborated in full and emptied afterwards.
foreach unit $::env(GLUE_UNITS) {
  blackbox "${unit}\$$::env(DESIGN_NAME).u_*"
}
hierarchy -top $::env(DESIGN_NAME)
