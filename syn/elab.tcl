# =============================================================================
# elab.tcl : Yosys elaboration checks of the whole design
# =============================================================================

yosys -import

set build [expr {[info exists ::env(ELAB_DIR)] ? $::env(ELAB_DIR) : "build/elab"}]
set files [exec scripts/flatten_f.sh rtl/tmb.f]
set macros [exec scripts/flatten_f.sh rtl/macros/macros.f]

# Read the design with the macro simulation models, at the reduced size when
# ELAB_SESSIONS is set
set defines [list -D SYNTHESIS]
if {[info exists ::env(ELAB_SESSIONS)]} { lappend defines -D TMB_SESSIONS=$::env(ELAB_SESSIONS) }
read_slang {*}$defines --top tmb_top {*}$files {*}$macros
hierarchy -check -top tmb_top

# Undriven bits
# The slang frontend drives every undriven bit through a $buf cell from an x
# constant, so such a cell names an undriven net. Other x constants (mux
# defaults, asynchronous memory read clocks) are not undriven nets.
write_rtlil $build/elab.il
set handle [open $build/elab.il r]
set undriven 0
set cell ""
set driver ""
while {[gets $handle line] >= 0} {
  if {[regexp {^\s*cell (\S+)} $line -> type]} {
    set cell $type
    set driver ""
  } elseif {[regexp {^\s*connect \\A (.*)$} $line -> value]} {
    set driver $value
  } elseif {[regexp {^\s*connect \\Y (.*)$} $line -> sink]} {
    if {$cell eq "\$buf" && [regexp {[0-9]+'[01]*x} $driver]} {
      incr undriven
      log "undriven: $sink"
    }
  } elseif {[regexp {^\s*end$} $line]} {
    set cell ""
  }
}
close $handle
if {$undriven > 0} { error "elab: $undriven undriven nets" }
yosys proc
flatten

# Latches, loops and multiple drivers
opt_clean
check -assert -nolatches
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
log "elab: no latch, no combinational loop, no undriven or multiply driven net"
