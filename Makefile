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

VERILATOR    ?= verilator
VFLAGS_COMMON := -Wall -Wno-fatal --assert -Irtl rtl/lint/waivers.vlt
VFLAGS_BUILD := --x-assign unique --x-initial unique -O2 -CFLAGS "-O2 -std=c++17" \
                --build-jobs $(JOBS)

.PHONY: all lint lint-verilator lint-slang test test-unit test-top perf elab model \
        synth synth-unit pnr gate coverage formal mutants clean

all: lint test elab

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/waivers.vlt \
	  -f $(RTL_F) -f $(MACRO_F) --top-module $(TOP)

lint-slang:
	slang -f $(RTL_F) -f $(MACRO_F) --top $(TOP) -Wextra -Wsign-compare -Wsign-conversion -Werror \
	  $(shell grep -v '^#' rtl/lint/slang_waivers.txt | grep -v '^$$')

# =============================================================================
# Elaboration checks
# =============================================================================

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp ELAB_DIR=$(BUILD)/elab yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# =============================================================================
# Simulation
# =============================================================================

test: test-unit test-top

test-unit:
	UNIT_JOBS=$(JOBS) UNIT_BUILD_JOBS=2 scripts/run_unit_tests.sh $(BUILD)/unit

TB_SRCS := $(wildcard dv/tb/*.cpp)
TB_HDRS := $(wildcard dv/tb/*.h) sw/include/tmb_regs.h

BIND_F       := dv/bind/bind.f
BIND_SRCS    := $(shell scripts/flatten_f.sh $(BIND_F) 2>/dev/null)

$(BUILD)/top/Vtmb_top: $(RTL_SRCS) $(BIND_SRCS) $(TB_SRCS) $(TB_HDRS)
	mkdir -p $(BUILD)/top
	$(VERILATOR) --cc --exe --build $(VFLAGS_COMMON) $(VFLAGS_BUILD) \
	  -f $(RTL_F) -f $(MACRO_F) -f $(BIND_F) --top-module $(TOP) \
	  -CFLAGS "-I$(CURDIR)/dv/tb -I$(CURDIR)/sw/include" -LDFLAGS "-lz" \
	  --Mdir $(BUILD)/top/obj -o $(abspath $@) $(addprefix $(CURDIR)/,$(TB_SRCS))

test-top: $(BUILD)/top/Vtmb_top
	TOP_JOBS=$(JOBS) scripts/run_top_tests.sh $(BUILD)/top dv/tests/known_failures.list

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

# Full-size synthesis and the timing of every unit
synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn CORES=$(JOBS)

# One unit through global placement and repair_design (UNIT=tmb_tag)
synth-unit:
	$(MAKE) -C syn timing BUILD=$(abspath $(BUILD))/syn UNIT=$(UNIT) CORES=$(JOBS)

# Unit layouts, or one with UNIT=tmb_tag
pnr:
	$(MAKE) -C syn $(if $(UNIT),pnr-unit UNIT=$(UNIT),pnr) BUILD=$(abspath $(BUILD))/pnr CORES=$(JOBS)

# Gate-level reset and register read (outside CI). The netlist is the
# top-level glue of the timing run of the top and the synthesized netlist of
# every unit, all from make synth.
UNITS        := tmb_host tmb_spec_tx tmb_tx_sched tmb_tag tmb_mac tmb_rx_parse tmb_tcp_rx \
                tmb_tcp_state tmb_timer tmb_retx_buf tmb_ctl_proto
SYN_RESULTS   = $(abspath $(BUILD))/syn/$(1)/results/asap7/$(2)/base
GATE_NETLIST := $(call SYN_RESULTS,glue,tmb_top)/glue.v \
                $(foreach unit,$(UNITS),$(call SYN_RESULTS,$(unit),$(unit))/1_2_yosys.v)
ASAP7_MODELS  = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate:
	mkdir -p $(BUILD)/gate
	iverilog -g2012 -s tmb_gate_tb -o $(BUILD)/gate/tmb_gate_tb dv/gate/tmb_gate_tb.sv \
	  $(GATE_NETLIST) $(ASAP7_MODELS) $(shell scripts/flatten_f.sh $(MACRO_F))
	cd $(BUILD)/gate && vvp -n tmb_gate_tb | tee gate.log
	grep -q '^TEST PASSED' $(BUILD)/gate/gate.log

clean:
	rm -rf $(BUILD)
