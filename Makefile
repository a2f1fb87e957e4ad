# =============================================================================
# Makefile : lint, test, elab, model and flow targets
# =============================================================================

SHELL        := /bin/bash
BUILD        ?= build
JOBS         ?= $(shell nproc)
TOP          := tmb_top
RTL_F        := rtl/tmb.f
MACRO_F      := rtl/macros/macros.f
RTL_SRCS     := $(shell scripts/flatten_f.sh $(RTL_F) 2>/dev/null) $(shell scripts/flatten_f.sh $(MACRO_F) 2>/dev/null)

# Session counts of the two shipped builds. The full build is the default of
# tmb_pkg, and the reduced build sets TMB_SESSIONS. SESSIONS=8 on the command
# line runs synth, synth-unit and pnr at the reduced size.
FULL_SESSIONS    := 64
REDUCED_SESSIONS := 8
SESSIONS         ?=

VERILATOR    ?= verilator
VFLAGS_COMMON := -Wall -Wno-fatal --assert -Irtl rtl/lint/waivers.vlt
VFLAGS_BUILD := --x-assign unique --x-initial unique -O2 -CFLAGS "-O2 -std=c++17" \
                --build-jobs $(JOBS)

.PHONY: all help lint lint-verilator lint-slang test test-unit test-unit-reduced test-top test-reduced perf elab model \
        synth synth-unit pnr gate coverage formal mutants clean

all: lint test elab

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/waivers.vlt \
	  -f $(RTL_F) -f $(MACRO_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/waivers.vlt +define+TMB_SESSIONS=$(REDUCED_SESSIONS) \
	  -f $(RTL_F) -f $(MACRO_F) --top-module $(TOP)

SLANG_FLAGS := -Wextra -Wsign-compare -Wsign-conversion -Werror \
               $(shell grep -v '^\#' rtl/lint/slang_waivers.txt | grep -v '^$$')

lint-slang:
	slang -f $(RTL_F) -f $(MACRO_F) --top $(TOP) $(SLANG_FLAGS)
	slang -f $(RTL_F) -f $(MACRO_F) --top $(TOP) -DTMB_SESSIONS=$(REDUCED_SESSIONS) $(SLANG_FLAGS)

# =============================================================================
# Elaboration checks
# =============================================================================

elab:
	mkdir -p $(BUILD)/elab $(BUILD)/elab_s$(REDUCED_SESSIONS)
	TMPDIR=/tmp ELAB_DIR=$(BUILD)/elab yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	TMPDIR=/tmp ELAB_DIR=$(BUILD)/elab_s$(REDUCED_SESSIONS) ELAB_SESSIONS=$(REDUCED_SESSIONS) \
	  yosys -q -l $(BUILD)/elab_s$(REDUCED_SESSIONS)/elab.log -c syn/elab.tcl

# =============================================================================
# Simulation
# =============================================================================

test: test-unit test-unit-reduced test-top test-reduced

test-unit:
	UNIT_JOBS=$(JOBS) UNIT_BUILD_JOBS=2 scripts/run_unit_tests.sh $(BUILD)/unit

# The benches whose session count follows the build, again at the reduced
# size. The RTL define and the C++ harness's TMB_BUILD_SESSIONS are both set.
REDUCED_BENCHES := host_regs retx_buf spec_tx

test-unit-reduced:
	UNIT_SESSIONS=$(REDUCED_SESSIONS) UNIT_JOBS=$(JOBS) UNIT_BUILD_JOBS=2 scripts/run_unit_tests.sh \
	  $(BUILD)/unit_s$(REDUCED_SESSIONS) $(REDUCED_BENCHES)

TB_SRCS := $(wildcard dv/tb/*.cpp)
TB_HDRS := $(wildcard dv/tb/*.h) sw/include/tmb_regs.h

BIND_F       := dv/bind/bind.f
BIND_SRCS    := $(shell scripts/flatten_f.sh $(BIND_F) 2>/dev/null)

# The harness takes the session count of its model from TMB_BUILD_SESSIONS,
# set from the same variable as the RTL define.
# verilate_top <folder> <sessions>
define verilate_top
	mkdir -p $(1)
	$(VERILATOR) --cc --exe --build $(VFLAGS_COMMON) $(VFLAGS_BUILD) +define+TMB_SESSIONS=$(2) \
	  -f $(RTL_F) -f $(MACRO_F) -f $(BIND_F) --top-module $(TOP) \
	  -CFLAGS "-I$(CURDIR)/dv/tb -I$(CURDIR)/sw/include -DTMB_BUILD_SESSIONS=$(2)" -LDFLAGS "-lz" \
	  --Mdir $(1)/obj -o $(abspath $(1))/Vtmb_top $(addprefix $(CURDIR)/,$(TB_SRCS))
endef

$(BUILD)/top/Vtmb_top: $(RTL_SRCS) $(BIND_SRCS) $(TB_SRCS) $(TB_HDRS)
	$(call verilate_top,$(BUILD)/top,$(FULL_SESSIONS))

$(BUILD)/top_s$(REDUCED_SESSIONS)/Vtmb_top: $(RTL_SRCS) $(BIND_SRCS) $(TB_SRCS) $(TB_HDRS)
	$(call verilate_top,$(BUILD)/top_s$(REDUCED_SESSIONS),$(REDUCED_SESSIONS))

test-top: $(BUILD)/top/Vtmb_top
	TOP_JOBS=$(JOBS) scripts/run_top_tests.sh $(BUILD)/top dv/tests/known_failures.list

# Reduced build: the tests of dv/tests/reduced.list
test-reduced: $(BUILD)/top_s$(REDUCED_SESSIONS)/Vtmb_top
	TOP_JOBS=$(JOBS) scripts/run_top_tests.sh $(BUILD)/top_s$(REDUCED_SESSIONS) \
	  dv/tests/known_failures.list dv/tests/reduced.list

# Full-length target measurements (outside CI)
perf: $(BUILD)/top/Vtmb_top
	cd $(BUILD)/top && ./Vtmb_top +test=rx_rate_64b +seed=1 +frames=200000
	scripts/run_soak.sh $(BUILD)/top 24 1000000 +known_issues=1

# =============================================================================
# Coverage and formal proofs
# =============================================================================

coverage:
	COVERAGE_JOBS=$(JOBS) scripts/run_coverage.sh $(BUILD)/coverage

formal:
	scripts/run_formal.sh $(BUILD)/formal

# =============================================================================
# Mutants
# =============================================================================

mutants:
	MUTANT_JOBS=$(JOBS) scripts/run_mutants.sh $(BUILD)/mutants

# =============================================================================
# Protocol models (outside CI)
# =============================================================================

model:
	scripts/run_models.sh $(BUILD)/model

# =============================================================================
# Synthesis and layout (outside CI)
# =============================================================================

# Flow runs at the reduced size (SESSIONS=8) build in their own folders
SYN_BUILD := $(abspath $(BUILD))/syn$(if $(SESSIONS),_s$(SESSIONS))

# Synthesis and the timing of every unit
synth:
	$(MAKE) -C syn synth BUILD=$(SYN_BUILD) CORES=$(JOBS) SESSIONS=$(SESSIONS)

# One unit through global placement and repair_design (UNIT=tmb_tag)
synth-unit:
	$(MAKE) -C syn timing BUILD=$(SYN_BUILD) UNIT=$(UNIT) CORES=$(JOBS) SESSIONS=$(SESSIONS)

# Every unit's layout, or one with UNIT=tmb_tag. Each unit is laid out at
# its size of syn/Makefile (build/pnr/u or build/pnr_s8/u), or at SESSIONS.
pnr:
	$(MAKE) -C syn $(if $(UNIT),pnr-unit UNIT=$(UNIT),pnr) BUILD=$(abspath $(BUILD)) CORES=$(JOBS) \
	  SESSIONS=$(SESSIONS)

# =============================================================================
# Gate-level test (outside CI)
# =============================================================================

# The netlist is tmb_top synthesized at the reduced size, because the
# full-size netlist does not fit the build machines. Yosys maps its cells to
# gates and flops from their Liberty functions and flattens it, so Verilator
# builds plain logic instead of one module per cell. The C++ harness runs the
# tests of dv/gate/tests.list on that netlist, and Icarus runs the reset from
# X on the netlist as synthesized, with the PDK cell models. Every step is
# timed into $(GATE_DIR)/times.txt. Verilator needs about 14 GB on this
# netlist, so the C++ is compiled in a step of its own, after it has exited.
# The model is compiled without optimization, because -O1 takes about six
# times as long to compile and saves only half of the short test run.
GATE_SESSIONS := $(REDUCED_SESSIONS)
GATE_DIR      := $(abspath $(BUILD))/gate
GATE_NETLIST  := $(GATE_DIR)/syn/tmb_top/results/asap7/tmb_top/base/1_2_yosys.v
GATE_STAT     := $(GATE_DIR)/syn/tmb_top/reports/asap7/tmb_top/base/synth_stat.txt
GATE_FLAT     := $(GATE_DIR)/flat/tmb_top.v
GATE_STEP     := scripts/gate_step.sh $(GATE_DIR)/times.txt
ASAP7_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_MODELS   = $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v
GATE_VFLAGS   := -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN --x-assign unique --x-initial unique \
                 --output-split 20000 --output-split-cfuncs 20000 --output-groups $(JOBS) \
                 -CFLAGS "-std=c++17"

gate:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME not set"; exit 1; }
	rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)/harness $(GATE_DIR)/flat
	$(GATE_STEP) synthesis $(GATE_DIR)/synth.log \
	  $(MAKE) -C syn synth-top BUILD=$(GATE_DIR)/syn SESSIONS=$(GATE_SESSIONS) CORES=$(JOBS)
	test -s $(GATE_NETLIST) && test -s $(GATE_STAT)
	$(GATE_STEP) flatten $(GATE_DIR)/flat/flatten.log env TMPDIR=/tmp GATE_NETLIST=$(GATE_NETLIST) \
	  GATE_FLAT=$(GATE_FLAT) yosys -q -l $(GATE_DIR)/flat/yosys.log -c scripts/gate_flatten.tcl
	test -s $(GATE_FLAT)
	$(GATE_STEP) verilator $(GATE_DIR)/harness/verilator.log \
	  $(VERILATOR) --cc --exe $(GATE_VFLAGS) $(GATE_FLAT) $(shell scripts/flatten_f.sh $(MACRO_F)) \
	  --top-module $(TOP) -CFLAGS "-I$(CURDIR)/dv/tb -I$(CURDIR)/sw/include -DTMB_BUILD_SESSIONS=$(GATE_SESSIONS)" \
	  -LDFLAGS "-lz" --Mdir $(GATE_DIR)/harness/obj -o $(GATE_DIR)/harness/Vtmb_top \
	  $(addprefix $(CURDIR)/,$(TB_SRCS))
	$(GATE_STEP) compile $(GATE_DIR)/harness/build.log \
	  $(MAKE) -C $(GATE_DIR)/harness/obj -f V$(TOP).mk -j $(JOBS) OPT_FAST=-O0 OPT_SLOW=-O0
	test -x $(GATE_DIR)/harness/Vtmb_top
	$(GATE_STEP) test $(GATE_DIR)/harness/tests.log \
	  env TOP_JOBS=1 scripts/run_top_tests.sh $(GATE_DIR)/harness /dev/null dv/gate/tests.list
	$(GATE_STEP) icarus-build $(GATE_DIR)/iverilog.log \
	  iverilog -g2012 -s tmb_gate_tb -o $(GATE_DIR)/tmb_gate_tb dv/gate/tmb_gate_tb.sv \
	  $(GATE_NETLIST) $(ASAP7_MODELS) $(shell scripts/flatten_f.sh $(MACRO_F))
	$(GATE_STEP) icarus-run $(GATE_DIR)/gate.log vvp -n $(GATE_DIR)/tmb_gate_tb
	grep -q '^TEST PASSED' $(GATE_DIR)/gate.log
	@echo "gate: netlist of $(GATE_SESSIONS) sessions"
	@grep -E "cells$$" $(GATE_STAT) | tail -n 1
	@cat $(GATE_DIR)/harness/results.txt
	@grep -h -E "^(cycles|TEST)" $(GATE_DIR)/harness/logs/*.log
	@grep "^TEST" $(GATE_DIR)/gate.log
	@cat $(GATE_DIR)/times.txt

clean:
	rm -rf $(BUILD)

help:
	@echo "CI targets"
	@echo "  lint          Verilator -Wall and slang at 64 and 8 sessions"
	@echo "  test          unit tests, the host, retransmit and spec_tx benches at 8 sessions,"
	@echo "                top-level tests, and the reduced build (8 sessions) with"
	@echo "                dv/tests/reduced.list (test-unit, test-unit-reduced, test-top, test-reduced)"
	@echo "  elab          Yosys elaboration checks at 64 and 8 sessions"
	@echo "  coverage      line, branch and cover-point coverage"
	@echo "  formal        SymbiYosys proofs"
	@echo "  mutants       mutants against their tests"
	@echo "Outside CI"
	@echo "  perf          full-length target measurements"
	@echo "  model         Murphi models"
	@echo "  synth         synthesis of tmb_top and the timing of every unit"
	@echo "  synth-unit    one unit to placement and repair_design (UNIT=tmb_tag)"
	@echo "  pnr           unit layouts, or one with UNIT=tmb_tag"
	@echo "                synth, synth-unit and pnr take SESSIONS=8 for the reduced size"
	@echo "  gate          reduced-size netlist: one top-level test in Verilator and"
	@echo "                the reset from X in Icarus"
	@echo "Variables: BUILD (build), JOBS (compile jobs), FLOW_HOME (OpenROAD flow)"
