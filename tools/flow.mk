# Tool commands for the simulator, synthesis and elaboration checks

SIM_RUN := tools/sim.sh
GLS_RUN := tools/gls_sim.sh
export SIM_CACHE := $(abspath $(BUILD))/test/sim-cache
TOOLS_USED := poppy gatesyn

# Macro models are read as declarations only
MACROS := $(basename $(notdir $(wildcard rtl/sim/fake*.sv)))
MACRO_OURS := $(addprefix --ours ,$(wildcard rtl/sim/fake*.sv))
MACRO_BOXES := $(addprefix --blackbox ,$(MACROS))

ELAB_CMD = gatesyn lint --top frb_top --rules chip --no-latches $(MACRO_OURS) $(MACRO_BOXES)

SYNTH_CMD = gatesyn tools/synth.tcl

tool-versions:
	@gatesyn --version
	@poppy --version
	@laypnr -version
	@eqcheck --version
