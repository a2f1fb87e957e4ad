# =============================================================================
# Makefile : synthesis, unit timing and layout through the OpenROAD flow
# =============================================================================

ifndef FLOW_HOME
$(error FLOW_HOME must name the OpenROAD flow folder)
endif

SHELL     := /bin/bash
BUILD     ?= $(CURDIR)/../build/syn
UNIT      ?= tmb_top
CORES     ?= 2
ROOT      := $(abspath $(CURDIR)/..)

UNITS     := tmb_tag tmb_tx_sched tmb_ctl_proto tmb_mac tmb_tcp_rx tmb_host \
             tmb_timer tmb_rx_parse tmb_retx_buf tmb_spec_tx tmb_tcp_state

# Layout sizes
# Units of more than 40,000 cells at full size are laid out at the reduced
# size, the others at full size. SESSIONS on the command line sets one size
# for every unit.
PNR_FULL    := tmb_tag tmb_tx_sched tmb_mac tmb_timer
PNR_REDUCED := tmb_ctl_proto tmb_rx_parse tmb_tcp_rx tmb_host tmb_retx_buf tmb_spec_tx \
               tmb_tcp_state
REDUCED     := 8
pnr_size     = $(if $(SESSIONS),$(SESSIONS),$(if $(filter $(1),$(PNR_REDUCED)),$(REDUCED)))
PNR_SIZE    := $(call pnr_size,$(UNIT))
PNR_HOME    := $(BUILD)/pnr$(if $(PNR_SIZE),_s$(PNR_SIZE))/$(UNIT)

FLOW       = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk \
             UNIT=$(UNIT) NUM_CORES=$(CORES)
RESULTS    = results/asap7/$(UNIT)/base
REPORTS    = reports/asap7/$(UNIT)/base
LOGS       = logs/asap7/$(UNIT)/base

# Unit timing runs skip two steps that only cost run time. Setup repair at the
# floorplan stage works on a netlist whose high-fanout nets are unbuffered,
# and routability-driven placement does not change the timing estimate.
# Placement stays timing-driven, as in the layout, because without it the
# high-fanout selects of a unit are spread over the die and their buffer
# chains decide the slack.
TIMING_VARS = REMOVE_ABC_BUFFERS=1 GPL_ROUTABILITY_DRIVEN=0

.PHONY: synth synth-top timing timing-units $(UNITS:%=timing-%) glue pnr pnr-unit pnr-units

# =============================================================================
# Full-size synthesis and unit timing
# =============================================================================

# The paths between units are timed even when a unit fails, and the target
# fails after both
synth:
	$(MAKE) synth-top
	status=0; $(MAKE) timing-units || status=1; $(MAKE) glue || status=1; exit $$status

synth-top:
	$(FLOW) UNIT=tmb_top WORK_HOME=$(BUILD)/tmb_top synth
	grep -E "cells$$|Chip area for module '.tmb_top'" \
	  $(BUILD)/tmb_top/reports/asap7/tmb_top/base/synth_stat.txt

# One unit through synthesis, floorplan, global placement and repair_design
timing:
	$(FLOW) WORK_HOME=$(BUILD)/$(UNIT) $(TIMING_VARS) 3_4_place_resized
	$(FLOW) WORK_HOME=$(BUILD)/$(UNIT) run RUN_SCRIPT=$(CURDIR)/unit_timing.tcl \
	  TIMING_ODB=3_4_place_resized.odb TIMING_REPORT=$(BUILD)/$(UNIT)/timing.rpt \
	  RUN_LOG_NAME_STEM=timing
	$(ROOT)/scripts/timing_report.py $(BUILD)/$(UNIT)/timing.rpt

# Every unit is timed before the result is given, CORES units at once with
# one core each
timing-units:
	$(MAKE) -k -j $(CORES) -O $(UNITS:%=timing-%) CORES=1 || { \
	  echo "timing failed:$$(for unit in $(UNITS); do \
	    test -e $(BUILD)/$$unit/timing.passed || printf ' %s' $$unit; done)"; exit 1; }

# The flow's own makefile is not safe for parallel steps, so each unit runs
# its steps one at a time
$(UNITS:%=timing-%): timing-%:
	rm -f $(BUILD)/$*/timing.passed
	$(MAKE) -j1 timing UNIT=$*
	touch $(BUILD)/$*/timing.passed

# Paths between units: the top with every unit replaced by its timing model.
# The units are emptied after elaboration (glue_blackbox.tcl), and their
# instances are renamed from the elaborated names (tmb_tag$tmb_top.u_tag) to
# the unit names of the timing models and unit netlists.
GLUE = $(BUILD)/glue/results/asap7/tmb_top/base

glue:
	$(FLOW) UNIT=tmb_top WORK_HOME=$(BUILD)/glue SYNTH_HIERARCHICAL=0 \
	  SYNTH_CANONICALIZE_TCL=$(CURDIR)/glue_blackbox.tcl GLUE_UNITS="$(UNITS)" $(GLUE)/1_2_yosys.v
	perl -pe 's/\\(tmb_\w+)\$$tmb_top\.u_\w+ /$$1/' $(GLUE)/1_2_yosys.v > $(GLUE)/glue.v
	$(FLOW) UNIT=tmb_top WORK_HOME=$(BUILD)/glue OPENROAD_CMD="sta -exit -no_init -threads $(CORES)" \
	  run RUN_SCRIPT=$(CURDIR)/glue_timing.tcl GLUE_NETLIST=$(GLUE)/glue.v \
	  UNIT_MODELS="$(foreach unit,$(UNITS),$(BUILD)/$(unit)/timing.lib)" \
	  TIMING_REPORT=$(BUILD)/glue/timing.rpt RUN_LOG_NAME_STEM=glue
	$(ROOT)/scripts/timing_report.py $(BUILD)/glue/timing.rpt

# =============================================================================
# Layout
# =============================================================================

pnr: pnr-units

pnr-unit:
	$(FLOW) WORK_HOME=$(PNR_HOME) SESSIONS=$(PNR_SIZE) finish
	$(FLOW) WORK_HOME=$(PNR_HOME) SESSIONS=$(PNR_SIZE) run RUN_SCRIPT=$(CURDIR)/pnr_timing.tcl \
	  TIMING_REPORT=$(PNR_HOME)/pnr.rpt RUN_LOG_NAME_STEM=pnr_timing
	$(ROOT)/scripts/pnr_report.py $(PNR_HOME)/pnr.rpt $(PNR_HOME)/$(REPORTS) $(PNR_HOME)/$(LOGS)

# Every unit is laid out, smallest first, before the result is given
pnr-units:
	failed=""; for unit in $(PNR_FULL) $(PNR_REDUCED); do \
	  $(MAKE) pnr-unit UNIT=$$unit || failed="$$failed $$unit"; done; \
	  if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi
