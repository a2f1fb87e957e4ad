# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

TMB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
# UNIT names the module that is built: tmb_top for the whole design, or one
# of the eleven units for the unit-by-unit runs.
UNIT                     ?= tmb_top
export PLATFORM           = asap7
export DESIGN_NAME        = $(UNIT)
export DESIGN_NICKNAME    = $(UNIT)

export VERILOG_FILES      = $(addprefix $(TMB_ROOT)/,$(shell cd $(TMB_ROOT) && scripts/flatten_f.sh rtl/tmb.f))

export SDC_FILE           = $(TMB_ROOT)/syn/constraint.sdc

# Reduced size
# SESSIONS sets the session count of every unit, and with it the session
# tables, the CAM and the timer wheel. Empty is the full size.
ifneq ($(SESSIONS),)
export VERILOG_DEFINES   += -D TMB_SESSIONS=$(SESSIONS)
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL ?= 1

# Macros
TMB_MACROS                = fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
                            fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS    = $(foreach m,$(TMB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(TMB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# A 5 um halo per macro keeps neighbours about 10 um apart, so the rows
# between them (about 6 um wide inside the 2 um row halo) always hold an M5
# strap pair of the 5.4 um grid pitch. A narrower channel stops the grid with
# PDN-0179.
export MACRO_PLACE_HALO   = 5 5
export GDS_ALLOW_EMPTY    = fake.*
export ADDER_MAP_FILE    :=

# Corners
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.55

# Clock tree
# The flow's arguments, with the non-default rule of the clock root turned
# off. That rule doubles the spacing of the root net, which starts at the clk
# pin, and the pins are placed one track apart (below), so the router cannot
# leave the pin without a spacing violation against its neighbours.
export CTS_ARGS           = -sink_clustering_enable -repair_clock_nets -apply_ndr none

# Timing repair after the clock tree runs from cts_repair.tcl, which raises
# the resizer's buffer allowance for the hold buffers of unit inputs.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL       = $(TMB_ROOT)/syn/cts_repair.tcl

# Hold is repaired to 20 ps of slack after the clock tree and after global
# routing, because the parasitics that OpenRCX extracts from the routed
# layout leave a few ps less hold slack at BC than the estimates the repair
# works with.
export HOLD_SLACK_MARGIN  = 20

# Pins
# The small units carry wide inputs (session tables, beats and descriptors),
# so pins are placed one track apart to fit on the die edge.
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks
