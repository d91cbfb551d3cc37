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
ELAB_REDUCE_CMD = gatesyn lint --top frb_reduce --rules chip --no-latches $(MACRO_OURS) $(MACRO_BOXES)
ELAB_CC_CMD = gatesyn lint --top frb_cc --rules chip --no-latches $(MACRO_OURS) $(MACRO_BOXES)

SYNTH_CMD = gatesyn tools/synth.tcl
SYNTH_BLOCK_CMD = gatesyn tools/synth_block.tcl

tool-versions:
	@gatesyn --version
	@poppy --version
	@laypnr -version
	@eqcheck --version

# Layout of one slice at the layout size, on laypnr in the stock flow
# Port delays are on a virtual clock that follows the slice's clock tree. The flow's
# PNR_ALIGN_VIRTUAL_CLOCKS alone was seen to leave its latency at 0, so hooks set it too.
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_CORES ?= 4
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/frb_slice/base
PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/frb_slice/base
PNR_LOGS = $(PNR_DIR)/flow/logs/asap7/frb_slice/base
PNR_EQ_WALL_S ?= 3600
PNR_EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_HOOK = $(abspath tools/pnr_align_ports.tcl)
PNR_FLOW = PNR_ALIGN_VIRTUAL_CLOCKS=1 $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
  PRE_FLOORPLAN_TCL=$(PNR_HOOK) PRE_CTS_TCL=$(PNR_HOOK) \
  WORK_HOME=$(PNR_DIR)/flow OPENROAD_EXE=$(shell command -v laypnr) \
  SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/frb_slice.v NUM_CORES=$(PNR_CORES)
TOOLS_USED += laypnr eqcheck

.PHONY: pnr pnr-synth pnr-flow pnr-check pnr-eq

pnr:
	$(MAKE) pnr-flow
	$(MAKE) -k pnr-check pnr-eq

pnr-synth:
	@mkdir -p $(PNR_DIR)/synth
	gatesyn tools/synth_layout.tcl $(PNR_DIR)/synth $(RTL_F) pnr/frb_slice.sdc frb_slice 12000 SETS=$(LAYOUT_SETS) 2>&1 | tee $(PNR_DIR)/synth/synth.log

pnr-flow: pnr-synth
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/flow $(PNR_DIR)/runtime.txt
	@start=$$(date +%s); \
	$(PNR_FLOW) 2>&1 | tee $(PNR_DIR)/flow.log || exit 1; \
	echo "flow_seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/runtime.txt
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath pnr/signoff.tcl) RUN_LOG_NAME_STEM=signoff

pnr-check:
	pnr/check_signoff.py $(PNR_REPORTS) $(PNR_LOGS) $(PNR_DIR)/runtime.txt

pnr-eq:
	tools/eqcheck_block.sh frb_slice $(PNR_DIR)/synth $(PNR_EQ_NETLIST) $(PNR_DIR)/eq $(PNR_EQ_WALL_S) SETS=$(LAYOUT_SETS)

# Layout of the whole reduction engine, on laypnr in the stock flow
# Its port delays are on the real clock, so it needs no alignment hook.
PNR_REDUCE_DIR = $(abspath $(BUILD))/pnr-reduce
PNR_REDUCE_RESULTS = $(PNR_REDUCE_DIR)/flow/results/asap7/frb_reduce/base
PNR_REDUCE_REPORTS = $(PNR_REDUCE_DIR)/flow/reports/asap7/frb_reduce/base
PNR_REDUCE_LOGS = $(PNR_REDUCE_DIR)/flow/logs/asap7/frb_reduce/base
PNR_REDUCE_EQ_NETLIST ?= $(PNR_REDUCE_RESULTS)/6_final.v
PNR_REDUCE_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/reduce/config.mk) \
  WORK_HOME=$(PNR_REDUCE_DIR)/flow OPENROAD_EXE=$(shell command -v laypnr) \
  SYNTH_NETLIST_FILES=$(PNR_REDUCE_DIR)/synth/frb_reduce.v NUM_CORES=$(PNR_CORES)

.PHONY: pnr-reduce pnr-reduce-synth pnr-reduce-flow pnr-reduce-check pnr-reduce-eq

pnr-reduce:
	$(MAKE) pnr-reduce-flow
	$(MAKE) -k pnr-reduce-check pnr-reduce-eq

pnr-reduce-synth:
	@mkdir -p $(PNR_REDUCE_DIR)/synth
	gatesyn tools/synth_layout.tcl $(PNR_REDUCE_DIR)/synth $(REDUCE_F) pnr/reduce/frb_reduce.sdc frb_reduce 5000 2>&1 | tee $(PNR_REDUCE_DIR)/synth/synth.log

pnr-reduce-flow: pnr-reduce-synth
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr-reduce: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_REDUCE_DIR)/flow $(PNR_REDUCE_DIR)/runtime.txt
	@start=$$(date +%s); \
	$(PNR_REDUCE_FLOW) 2>&1 | tee $(PNR_REDUCE_DIR)/flow.log || exit 1; \
	echo "flow_seconds $$(( $$(date +%s) - start ))" > $(PNR_REDUCE_DIR)/runtime.txt
	$(PNR_REDUCE_FLOW) run RUN_SCRIPT=$(abspath pnr/signoff.tcl) RUN_LOG_NAME_STEM=signoff

pnr-reduce-check:
	pnr/check_signoff.py $(PNR_REDUCE_REPORTS) $(PNR_REDUCE_LOGS) $(PNR_REDUCE_DIR)/runtime.txt

pnr-reduce-eq:
	tools/eqcheck_block.sh frb_reduce $(PNR_REDUCE_DIR)/synth $(PNR_REDUCE_EQ_NETLIST) $(PNR_REDUCE_DIR)/eq $(PNR_EQ_WALL_S)

# Layout of the whole congestion-control engine, on laypnr in the stock flow
# Its port delays are on the real clock, as the reduction engine's are.
PNR_CC_DIR = $(abspath $(BUILD))/pnr-cc
PNR_CC_RESULTS = $(PNR_CC_DIR)/flow/results/asap7/frb_cc/base
PNR_CC_REPORTS = $(PNR_CC_DIR)/flow/reports/asap7/frb_cc/base
PNR_CC_LOGS = $(PNR_CC_DIR)/flow/logs/asap7/frb_cc/base
PNR_CC_EQ_NETLIST ?= $(PNR_CC_RESULTS)/6_final.v
PNR_CC_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/cc/config.mk) \
  WORK_HOME=$(PNR_CC_DIR)/flow OPENROAD_EXE=$(shell command -v laypnr) \
  SYNTH_NETLIST_FILES=$(PNR_CC_DIR)/synth/frb_cc.v NUM_CORES=$(PNR_CORES)

.PHONY: pnr-cc pnr-cc-synth pnr-cc-flow pnr-cc-check pnr-cc-eq

pnr-cc:
	$(MAKE) pnr-cc-flow
	$(MAKE) -k pnr-cc-check pnr-cc-eq

pnr-cc-synth:
	@mkdir -p $(PNR_CC_DIR)/synth
	gatesyn tools/synth_layout.tcl $(PNR_CC_DIR)/synth $(CC_F) pnr/cc/frb_cc.sdc frb_cc 6000 2>&1 | tee $(PNR_CC_DIR)/synth/synth.log

pnr-cc-flow: pnr-cc-synth
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr-cc: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_CC_DIR)/flow $(PNR_CC_DIR)/runtime.txt
	@start=$$(date +%s); \
	$(PNR_CC_FLOW) 2>&1 | tee $(PNR_CC_DIR)/flow.log || exit 1; \
	echo "flow_seconds $$(( $$(date +%s) - start ))" > $(PNR_CC_DIR)/runtime.txt
	$(PNR_CC_FLOW) run RUN_SCRIPT=$(abspath pnr/signoff.tcl) RUN_LOG_NAME_STEM=signoff

pnr-cc-check:
	pnr/check_signoff.py $(PNR_CC_REPORTS) $(PNR_CC_LOGS) $(PNR_CC_DIR)/runtime.txt

pnr-cc-eq:
	tools/eqcheck_block.sh frb_cc $(PNR_CC_DIR)/synth $(PNR_CC_EQ_NETLIST) $(PNR_CC_DIR)/eq $(PNR_EQ_WALL_S)
