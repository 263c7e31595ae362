# Layout of sag_top or sag_frer_top on ASAP7

PNR_TOP ?= sag_top
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export PLATFORM = asap7

export SDC_FILE = $(PNR_DIR)/$(PNR_TOP).sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# Add the RAM macros of the netlist
ifeq ($(PNR_TOP),sag_frer_top)
MACROS = fakeram_256x128 fakeram7_256x256
else
MACROS = fakeram_256x128 fakeram_256x64 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256
endif
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time setup at the slow corner and hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core for the macros and leave room for repair
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Time the reset from the clock tree on, once placement has buffered it
export PRE_CTS_TCL = $(PNR_DIR)/time_reset.tcl

# Count the port delays from the tree before any timing repair sees it, and
# let repair wait for global routing
export POST_CTS_TCL = $(PNR_DIR)/port_reference.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# Write the per-corner slacks and route checks for report.py
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl

export NUM_CORES ?= 6
