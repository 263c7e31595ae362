# Saguenay-TAS build and verification

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

RTL_F := rtl/sag.f
FRER_F := rtl/sag_frer.f
PTP_F := rtl/sag_ptp.f
RAM_MODELS := $(wildcard dv/ram_models/*.sv)
LINT_CFG := rtl/lint.vlt
REDUCED := -GPORTS=2 -GSTREAMS=16
PTP_REDUCED := -GPORTS=2 -GFIFO_DEPTH=16 -GSYNC_SLOTS=2

include tools/tools.mk

SEEDS ?= 50

.PHONY: all lint test regress elab coverage formal mutants model synth io-paths equiv
.PHONY: pnr pnr-frer pnr-netlist pnr-layout pnr-report pnr-equiv clean

all: lint test elab

# Lint the full-size and the reduced build
lint:
	@echo "lint: verilator, full size"
	verilator --lint-only -Wall $(LINT_CFG) -F $(RTL_F) $(RAM_MODELS) --top-module sag_top
	@echo "lint: verilator, reduced size"
	verilator --lint-only -Wall $(LINT_CFG) -F $(RTL_F) $(RAM_MODELS) --top-module sag_top $(REDUCED)
	@echo "lint: slang, full size"
	slang --quiet -F $(RTL_F) $(RAM_MODELS) --top sag_top
	@echo "lint: slang, reduced size"
	slang --quiet -F $(RTL_F) $(RAM_MODELS) --top sag_top $(REDUCED)
	@echo "lint: verilator, FRER unit, full size"
	verilator --lint-only -Wall $(LINT_CFG) -F $(FRER_F) $(RAM_MODELS) --top-module sag_frer_top
	@echo "lint: verilator, FRER unit, reduced size"
	verilator --lint-only -Wall $(LINT_CFG) -F $(FRER_F) $(RAM_MODELS) --top-module sag_frer_top $(REDUCED)
	@echo "lint: slang, FRER unit, full and reduced size"
	slang --quiet -F $(FRER_F) $(RAM_MODELS) --top sag_frer_top
	slang --quiet -F $(FRER_F) $(RAM_MODELS) --top sag_frer_top $(REDUCED)
	@echo "lint: verilator, gPTP core, full size"
	verilator --lint-only -Wall $(LINT_CFG) -F $(PTP_F) $(RAM_MODELS) --top-module sag_ptp_top
	@echo "lint: verilator, gPTP core, reduced size"
	verilator --lint-only -Wall $(LINT_CFG) -F $(PTP_F) $(RAM_MODELS) --top-module sag_ptp_top $(PTP_REDUCED)
	@echo "lint: slang, gPTP core, full and reduced size"
	slang --quiet -F $(PTP_F) $(RAM_MODELS) --top sag_ptp_top
	slang --quiet -F $(PTP_F) $(RAM_MODELS) --top sag_ptp_top $(PTP_REDUCED)
	@echo "lint: register headers"
	gcc -fsyntax-only -Wall -Wextra -Werror -x c sw/sag_tas_regs.h
	gcc -fsyntax-only -Wall -Wextra -Werror -x c sw/sag_frer_regs.h
	gcc -fsyntax-only -Wall -Wextra -Werror -x c sw/sag_ptp_regs.h
	@echo "lint: format of every RTL file"
	@for file in rtl/*.sv; do \
	  verible-verilog-format --flagfile=rtl/.verible-format --verify $$file > /dev/null \
	    || { echo "lint: $$file is not formatted"; exit 1; }; \
	done

# Run every unit and top-level test in the simulator
test:
	BUILD=$(BUILD)/test JOBS=$(JOBS) SIM_RUN=$(SIM_RUN) bash dv/run_tests.sh

# Run the seeded tests of dv/tests/regress.txt on seeds 1 to SEEDS
regress:
	BUILD=$(BUILD)/regress JOBS=$(JOBS) SEEDS=$(SEEDS) ONLY=$(ONLY) SIM_RUN=$(SIM_RUN) bash dv/regress.sh

# Elaborate for synthesis and refuse latches, loops and bad nets
elab:
	$(call ELAB,sag_top) -F $(RTL_F) $(ELAB_MODELS)
	$(call ELAB,sag_frer_top) -F $(FRER_F) $(ELAB_MODELS)
	$(call ELAB,sag_ptp_top) -F $(PTP_F) $(ELAB_MODELS)

# Line and branch coverage in Verilator
coverage:
	BUILD=$(BUILD)/coverage JOBS=$(JOBS) FULL=$(FULL) bash dv/run_coverage.sh

# Prove the reduced-size properties
formal:
	bash formal/run.sh

# Apply every mutant to a copy and run its test
mutants:
	SIM_RUN=$(SIM_RUN) bash dv/mutants/run.sh

# Check the FRER unit's pipeline and operations models
model:
	bash model/run.sh

# Synthesize every full-size top at the slow corner
synth:
	$(SYNTH) $(BUILD)/synth
	$(SYNTH) $(BUILD)/synth_frer sag_frer_top $(FRER_F)
	$(SYNTH) $(BUILD)/synth_ptp sag_ptp_top $(PTP_F)

# Check that no path runs from an input port to an output port of the netlist
io-paths: synth
	NETLIST=$(BUILD)/synth/sag_top.v sta -no_splash -exit syn/io_paths.tcl

# Prove the synthesized netlist equal to the RTL
equiv:
	$(EQUIV) --out $(BUILD)/equiv

# Synthesize, test the netlist, lay it out and check the layout of TOP
TOP ?= sag_top
PNR_FILES = $(if $(filter sag_frer_top,$(TOP)),$(FRER_F),$(RTL_F))
PNR_BUILD = $(BUILD)/$(if $(filter sag_frer_top,$(TOP)),pnr_frer,pnr)
PNR_NETLIST = $(PNR_BUILD)/synth/$(TOP).v
PNR_ROUTED = $(PNR_BUILD)/layout/results/asap7/$(TOP)/base/6_final.v

pnr: pnr-report pnr-equiv

pnr-frer:
	$(MAKE) pnr TOP=sag_frer_top

pnr-netlist:
	$(SYNTH) $(PNR_BUILD)/synth $(TOP) $(PNR_FILES)
	BUILD=$(PNR_BUILD)/gate TOP=$(TOP) NETLIST=$(PNR_NETLIST) GATE_RUN=$(GATE_RUN) bash dv/run_gate.sh

pnr-layout: pnr-netlist
	$(PNR) $(PNR_NETLIST) $(PNR_BUILD)/layout $(TOP)

pnr-report: pnr-layout
	python3 pnr/report.py $(PNR_BUILD)/layout/reports/asap7/$(TOP)/base $(PNR_BUILD)/layout/logs/asap7/$(TOP)/base

# Prove the routed netlist equal to the RTL, led by the stages of its synthesis
pnr-equiv: pnr-layout
	@if [ -z "$(EQUIV)" ]; then echo "pnr: no equivalence check is set (EQUIV)"; exit 1; fi
	$(EQUIV) --out $(PNR_BUILD)/equiv --netlist $(PNR_ROUTED) --top $(TOP) --hints $(PNR_BUILD)/synth/stages

clean:
	rm -rf $(BUILD)
