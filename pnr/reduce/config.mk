# Reduction engine layout settings for OpenROAD-flow-scripts

export PLATFORM = asap7
export DESIGN_NAME = frb_reduce
export DESIGN_NICKNAME = frb_reduce

# Take the gate netlist of the whole engine
PNR_DIR := $(dir $(DESIGN_CONFIG))
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_DIR)frb_reduce.sdc

# Name the SRAM and register-file macros of the engine
MACRO_NAMES = fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time both corners, and build at the slow one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the core for the passages between the macros
# The macros take about four fifths of the cell area, and every pin of an SRAM
# sits on one edge, so the passages need room for the 256-bit buses to those pins.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.40
export MACRO_PLACE_HALO = 2 2
