# Congestion-control engine layout settings for OpenROAD-flow-scripts

export PLATFORM = asap7
export DESIGN_NAME = frb_cc
export DESIGN_NICKNAME = frb_cc

# Take the gate netlist of the whole engine
PNR_DIR := $(dir $(DESIGN_CONFIG))
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_DIR)frb_cc.sdc

# Name the register-file macro of the flow state RAMs
MACRO_NAMES = fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time both corners, and build at the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core for the logic
# The standard cells take about two thirds of the placed area and the thirteen small
# macros the rest, so the core is packed closer than in the layouts led by macros.
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
