# layout of one 1,024 x 64 memory wrapper on ASAP7, from the synthesized netlist
# (SYNTH_NETLIST_FILES is given on the command line with the netlist of that run)

WRAPPER_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = pcs_mem_wrapper
export DESIGN_NICKNAME = pcs_mem_wrapper
export SDC_FILE = $(WRAPPER_DIR)/constraints.sdc

# the block's report hook, on the extracted parasitics
export POST_FINAL_REPORT_TCL = $(WRAPPER_DIR)/../layout/figures.tcl

# corners: slow for setup, fast for hold, both for every report
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the array on the register-file macro, 16 rows of two macros for 65 bits
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fakeregfile.*
export MACRO_PLACE_HALO = 4 4

# floorplan
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# repair aims a little past zero, so that the routed design keeps non-negative slack
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 10
export TNS_END_PERCENT = 100
