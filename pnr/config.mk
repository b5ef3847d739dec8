# OpenROAD-flow-scripts settings for cs_top_layout on ASAP7

export DESIGN_NAME = cs_top_layout
export DESIGN_NICKNAME = cs_top_layout
export PLATFORM = asap7

# The gate netlist comes from our own synthesis, so the flow's synthesis step
# only copies it. WORK_HOME is the layout's build folder.
PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/cs_top_layout.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_CONFIG_DIR)cs_top_layout.sdc

# Context RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for the flow, both corners for the reports. The macro has one
# Liberty view only, so both corners read the same one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Repair every failing endpoint after the clock tree and routing
export TNS_END_PERCENT = 100

export NUM_CORES = 4
