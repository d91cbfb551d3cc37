# Fribourg-LLC build and checks

SHELL := bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= 1
RTL_F := rtl/frb_rtl.f
SIM_F := rtl/frb_sim.f
REDUCE_F := rtl/frb_reduce.f
REDUCE_SIM_F := rtl/frb_reduce_sim.f
CC_F := rtl/frb_cc.f
CC_SIM_F := rtl/frb_cc_sim.f
LAYOUT_SETS := 64
TEST_LISTS := $(wildcard dv/*/tests.txt dv/unit/*/tests.txt)
FORMAL_PROOFS := $(wildcard formal/*.sby)
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla
NETLIST := $(BUILD)/synth/frb_top.v
SYNTH_SOURCES := $(RTL_F) $(shell grep -v '^[-+]' $(RTL_F)) syn/frb_top.sdc tools/synth.tcl tools/synth_inputs.tcl
GLS_LIST := dv/top/tests_gls.txt
GLS_F := dv/top/files_gls.f
REDUCE_NETLIST := $(BUILD)/synth/reduce/frb_reduce.v
REDUCE_SYNTH_SOURCES := $(REDUCE_F) $(shell grep -v '^[-+]' $(REDUCE_F)) syn/frb_engine.sdc tools/synth_block.tcl tools/synth_inputs.tcl
REDUCE_GLS_LIST := dv/reduce/tests_gls.txt
REDUCE_GLS_F := dv/reduce/files_gls.f
CC_NETLIST := $(BUILD)/synth/cc/frb_cc.v
CC_SYNTH_SOURCES := $(CC_F) $(shell grep -v '^[-+]' $(CC_F)) syn/frb_engine.sdc tools/synth_block.tcl tools/synth_inputs.tcl
CC_GLS_NETLIST := $(BUILD)/gls/cc/netlist/frb_cc_gates.v
CC_GLS_LIST := dv/cc/tests_gls.txt
CC_GLS_F := dv/cc/files_gls.f

.DEFAULT_GOAL := all

include tools/flow.mk

RUN_TESTS := dv/run_tests.sh --out $(BUILD)/test --jobs $(JOBS)

.PHONY: all lint lint-lists test test-verilator elab synth synth-cache synth-reduce synth-cc gls gls-reduce gls-cc mutants coverage model clean tools-check tool-versions formal formal-proof

all: lint test elab

# Every source must be in a file list
lint-lists:
	@for f in rtl/*.sv; do \
	  grep -qx "$$f" $(RTL_F) || { echo "$$f is missing from $(RTL_F)"; exit 1; }; \
	done
	@for f in $(wildcard rtl/sim/*.sv rtl/chk/*.sv); do \
	  grep -qx "$$f" $(SIM_F) || { echo "$$f is missing from $(SIM_F)"; exit 1; }; \
	done
	@for f in rtl/reduce/*.sv; do \
	  grep -qx "$$f" $(REDUCE_F) || { echo "$$f is missing from $(REDUCE_F)"; exit 1; }; \
	done
	@for f in $(wildcard rtl/reduce/chk/*.sv); do \
	  grep -qx "$$f" $(REDUCE_SIM_F) || { echo "$$f is missing from $(REDUCE_SIM_F)"; exit 1; }; \
	done
	@for f in rtl/cc/*.sv; do \
	  grep -qx "$$f" $(CC_F) || { echo "$$f is missing from $(CC_F)"; exit 1; }; \
	done
	@for f in $(wildcard rtl/cc/chk/*.sv); do \
	  grep -qx "$$f" $(CC_SIM_F) || { echo "$$f is missing from $(CC_SIM_F)"; exit 1; }; \
	done
	@for f in $$(grep -v '^-' $(RTL_F) $(SIM_F) $(REDUCE_F) $(REDUCE_SIM_F) $(CC_F) $(CC_SIM_F) | cut -d: -f2); do \
	  [ -f "$$f" ] || { echo "$$f is listed but missing"; exit 1; }; \
	done
	@for f in $(wildcard rtl/sim/*.sv); do \
	  grep -qx "$$f" $(GLS_F) || { echo "$$f is missing from $(GLS_F)"; exit 1; }; \
	done
	@for f in $$(grep -v '^[-+]' $(GLS_F)); do \
	  [ -f "$$f" ] || { echo "$$f is listed in $(GLS_F) but missing"; exit 1; }; \
	done
	@for f in $$(grep -v '^[-+]' $(REDUCE_GLS_F)); do \
	  [ -f "$$f" ] || { echo "$$f is listed in $(REDUCE_GLS_F) but missing"; exit 1; }; \
	done
	@for f in $$(grep -v '^[-+]' $(CC_GLS_F)); do \
	  [ -f "$$f" ] || { echo "$$f is listed in $(CC_GLS_F) but missing"; exit 1; }; \
	done

lint: lint-lists
	@echo "lint: Verilator, full size"
	verilator --lint-only -Wall lint/verilator.vlt --top-module frb_top -f $(SIM_F)
	@echo "lint: Verilator, $(LAYOUT_SETS) sets"
	verilator --lint-only -Wall lint/verilator.vlt --top-module frb_top -GSETS=$(LAYOUT_SETS) -f $(SIM_F)
	@echo "lint: slang, full size"
	slang --quiet -Wextra -Wundriven-port -Werror --top frb_top -f $(SIM_F)
	@echo "lint: slang, $(LAYOUT_SETS) sets"
	slang --quiet -Wextra -Wundriven-port -Werror --top frb_top -G SETS=$(LAYOUT_SETS) -f $(SIM_F)
	@echo "lint: Verilator, reduction engine"
	verilator --lint-only -Wall lint/verilator.vlt --top-module frb_reduce -f $(REDUCE_SIM_F)
	@echo "lint: slang, reduction engine"
	slang --quiet -Wextra -Wundriven-port -Werror --top frb_reduce -f $(REDUCE_SIM_F)
	@echo "lint: Verilator, congestion-control engine"
	verilator --lint-only -Wall lint/verilator.vlt --top-module frb_cc -f $(CC_SIM_F)
	@echo "lint: slang, congestion-control engine"
	slang --quiet -Wextra -Wundriven-port -Werror --top frb_cc -f $(CC_SIM_F)
	@echo "lint passed"

test:
	$(RUN_TESTS) --sim $(SIM_RUN) $(if $(filter 1,$(VERILATOR)),--verilator) $(TEST_LISTS)

test-verilator:
	$(RUN_TESTS) --no-sim --verilator $(TEST_LISTS)

elab:
	$(ELAB_CMD) -f $(RTL_F)
	$(ELAB_CMD) -G SETS=$(LAYOUT_SETS) -f $(RTL_F)
	$(ELAB_REDUCE_CMD) -f $(REDUCE_F)
	$(ELAB_CC_CMD) -f $(CC_F)
	@echo "elab passed"

synth: synth-cache synth-reduce synth-cc

synth-cache:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) $(BUILD)/synth $(RTL_F) syn/frb_top.sdc 2>&1 | tee $(BUILD)/synth/synth.log

synth-reduce:
	@mkdir -p $(BUILD)/synth/reduce
	$(SYNTH_BLOCK_CMD) $(BUILD)/synth/reduce $(REDUCE_F) syn/frb_engine.sdc frb_reduce 5000 2>&1 | tee $(BUILD)/synth/reduce/synth.log

synth-cc:
	@mkdir -p $(BUILD)/synth/cc
	$(SYNTH_BLOCK_CMD) $(BUILD)/synth/cc $(CC_F) syn/frb_engine.sdc frb_cc 6000 2>&1 | tee $(BUILD)/synth/cc/synth.log

# Synthesize again when the netlist is missing or older than an input
$(NETLIST): $(SYNTH_SOURCES)
	$(MAKE) synth-cache

gls: $(NETLIST)
	dv/run_gls.sh --out $(BUILD)/gls --jobs $(JOBS) --sim $(GLS_RUN) --netlist $(NETLIST) \
	  --synth-log $(BUILD)/synth/synth.log $(addprefix --source ,$(SYNTH_SOURCES)) $(GLS_LIST)

$(REDUCE_NETLIST): $(REDUCE_SYNTH_SOURCES)
	$(MAKE) synth-reduce

gls-reduce: $(REDUCE_NETLIST)
	dv/run_gls.sh --out $(BUILD)/gls/reduce --jobs $(JOBS) --sim $(GLS_RUN) --netlist $(REDUCE_NETLIST) \
	  --synth-log $(BUILD)/synth/reduce/synth.log $(addprefix --source ,$(REDUCE_SYNTH_SOURCES)) $(REDUCE_GLS_LIST)

$(CC_NETLIST): $(CC_SYNTH_SOURCES)
	$(MAKE) synth-cc

# Rename the netlist's top, so that the testbench's frb_cc is the shell of dv/cc/frb_cc_tb_gls.sv
$(CC_GLS_NETLIST): $(CC_NETLIST)
	@mkdir -p $(@D)
	sed 's/^module frb_cc(/module frb_cc_gates(/' $< > $@.tmp
	@[ $$(grep -c '^module frb_cc_gates(' $@.tmp) -eq 1 ] || { echo "gls-cc: no single frb_cc top in $<"; exit 1; }
	mv $@.tmp $@

gls-cc: $(CC_GLS_NETLIST)
	dv/run_gls.sh --out $(BUILD)/gls/cc --jobs $(JOBS) --sim $(GLS_RUN) --netlist $(CC_GLS_NETLIST) \
	  --synth-log $(BUILD)/synth/cc/synth.log $(addprefix --source ,$(CC_SYNTH_SOURCES) $(CC_NETLIST)) $(CC_GLS_LIST)

# Fail plainly when a tool is missing
tools-check:
	@for tool in make verilator slang $(FORMAL_TOOLS) $(TOOLS_USED); do \
	  command -v $$tool >/dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
	done
	@echo "every tool is on PATH"

# Every proof must pass; a failure, time-out, error or undecided result fails
# The proofs run side by side, each writing its verdict next to its log
formal:
	@[ -n "$(FORMAL_PROOFS)" ] || { echo "formal: no proofs in formal/"; exit 1; }
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "formal: $$tool is not on PATH"; exit 1; }; \
	done
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.verdict
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(JOBS) -I{} $(MAKE) --no-print-directory formal-proof PROOF={}
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  verdict=$(BUILD)/formal/$$(basename $$proof .sby).verdict; \
	  if [ ! -f $$verdict ]; then \
	    echo "formal: $$proof FAILED: no verdict"; failed=1; \
	  elif ! grep -q '^pass$$' $$verdict; then \
	    failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ] && echo "formal passed"; \
	exit $$failed

# Run one proof and record its verdict
formal-proof:
	@name=$$(basename $(PROOF) .sby); \
	log=$(abspath $(BUILD))/formal/$$name.log; \
	rm -rf $(BUILD)/formal/$$name; \
	(cd formal && sby -f -d $(abspath $(BUILD))/formal/$$name $$name.sby) >$$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $$log; then \
	  depth=$$(sed -n 's/^depth[[:space:]]*\([0-9]*\).*/\1/p' $(PROOF)); \
	  kind=proved; \
	  grep -q '^mode bmc' $(PROOF) && kind="passed, bounded to $$depth cycles"; \
	  echo "formal: $$name $$kind ($$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log) s)"; \
	  echo pass > $(BUILD)/formal/$$name.verdict; \
	else \
	  status=$$(grep -o 'DONE ([A-Z]*' $$log | tail -1 | cut -c7-); \
	  echo "formal: $$name FAILED: $${status:-no result}, see $$log"; \
	  echo fail > $(BUILD)/formal/$$name.verdict; \
	fi

mutants:
	dv/mutants/run_mutants.sh --sim $(SIM_RUN) --jobs $(JOBS) --out $(BUILD)/mutants

coverage:
	dv/coverage.py $(BUILD)/coverage $(JOBS) $(TEST_LISTS)

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)/test $(BUILD)/synth $(BUILD)/gls $(BUILD)/mutants $(BUILD)/coverage $(BUILD)/formal $(BUILD)/pnr $(BUILD)/pnr-reduce $(BUILD)/pnr-cc
