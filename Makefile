# Placid-NVMe build, lint and test targets.

include tools/tools.mk

BUILDS := large small
BUILD_DIR := build

# Width casts that are needed at other parameter values look useless at one,
# and a default in a unique case is kept on purpose for unknown selects.
SLANG_WARN := -Wextra -Wno-useless-cast -Wno-case-redundant-default --error-limit=50 -Werror

.PHONY: all lint lint-format test perf elab ci $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab formal mutants coverage

# The same six targets, with lint, elab, formal and the coverage builds beside
# the regression and the mutants, as CI runs them.
ci:
	dv/ci.sh

lint: $(BUILDS:%=lint-%) lint-format

$(BUILDS:%=lint-%): lint-%:
	verilator --lint-only -Wall --assert rtl/lint.vlt -f rtl/pln_$*.f --top-module pln_top
	slang -f rtl/pln_$*.f --top pln_top $(SLANG_WARN)
	slang -f rtl/pln_$*.f -f rtl/pln_chk.f --top pln_top -q
	verilator --lint-only --assert -Wno-fatal -Werror-IMPLICIT -Werror-PINMISSING rtl/lint.vlt \
	  -f rtl/pln_$*.f -f rtl/pln_chk.f --top-module pln_top

# Every RTL file must be as the formatter leaves it with its default settings.
lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@bad=$$(find rtl -name '*.sv' | sort | while read -r file; do \
	  verible-verilog-format "$$file" 2>/dev/null | cmp -s "$$file" - || echo "$$file"; done); \
	if [ -n "$$bad" ]; then echo "lint: not formatted:"; echo "$$bad"; exit 1; fi

test: model-selftest
	dv/regress.sh

# The performance targets at their full conditions (2,000 commands), outside CI.
perf:
	REGRESS_OUT=$(BUILD_DIR)/perf dv/regress.sh dv/tests_long.list

elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	$(call elab_cmd,rtl/pln_$*.f)

$(shell mkdir -p $(BUILD_DIR))

# SYNTHESIS
include tools/synth.mk

.PHONY: synth
synth: $(BUILDS:%=synth-%)

# LAYOUT
# The OpenROAD flow scripts place and route the netlist of synthesis into
# build/pnr/<build>, then the figures of the routed design are printed.
include tools/pnr.mk

PNR_CORES ?= 3

.PHONY: pnr pnr-small pnr-large $(BUILDS:%=layout-%)

# Sign-off runs on the small build whole. The large build is laid out by
# pnr-large alone, with no equivalence or gate-level step.
pnr: pnr-small

pnr-small:
	syn/signoff.sh small

pnr-large: synth-large
	$(MAKE) layout-large

$(BUILDS:%=layout-%): layout-%:
	@test -f $(BUILD_DIR)/syn/$*/pln_top.v || { echo "layout: no netlist, run make synth-$* first"; exit 1; }
	rm -rf $(BUILD_DIR)/pnr/$*
	mkdir -p $(BUILD_DIR)/pnr/$*
	# The flow's stages run one after another, and under make -j its floorplan
	# step can start before the netlist step has written its files.
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD_DIR)/pnr/$* PNR_BUILD=$* NUM_CORES=$(PNR_CORES) \
	  $(call pnr_tool_vars,$*) finish > $(BUILD_DIR)/pnr/$*/flow.log 2>&1 || { tail -30 $(BUILD_DIR)/pnr/$*/flow.log; exit 1; }
	$(call pnr_wiring_cmd,$(BUILD_DIR)/pnr/$*/results/asap7/pln_$*/base/6_final.odb,$(BUILD_DIR)/pnr/$*/wiring.txt) \
	  || { echo "layout: the wiring check did not run"; exit 1; }
	python3 syn/pnr/summary.py $(BUILD_DIR)/pnr/$* pln_$* > $(BUILD_DIR)/pnr/$*/summary.txt; \
	  status=$$?; cat $(BUILD_DIR)/pnr/$*/summary.txt; exit $$status

# EQUIVALENCE
# The routed netlist against the RTL, in build/equiv/<build>.
include tools/equiv.mk

# GATE-LEVEL SIMULATION
# The synthesized netlist runs the top-level testbench with the cell models
# of the platform. gls-<build> starts from a random state like the
# regression, and xstart-<build> starts from unknown values and fails when a
# control output is unknown after reset or an output of pln_top is neither
# checked nor listed as data.
.PHONY: $(BUILDS:%=gls-%) $(BUILDS:%=xstart-%)

# A gate-level test can run past the 900 s that a regression test is given.
GLS_TIMEOUT ?= 5400

gate_list = awk -v build=$(2) '$$2 == build' $(1) > $(3)

$(BUILDS:%=gls-%): gls-%:
	dv/gls/filelist.sh $* $(BUILD_DIR)/syn/$*/pln_top.v $(BUILD_DIR)/gls/$*
	$(call gate_list,dv/gls/gls.list,$*,$(BUILD_DIR)/gls/$*/gls.list)
	FILELIST_DIR=$(BUILD_DIR)/gls/$* TB_FILELIST=dv/gls/tb.f REGRESS_OUT=$(BUILD_DIR)/gls/$*/random \
	  JOBS=1 SIM_TIMEOUT=$(GLS_TIMEOUT) SIM_RANDOM_INIT_FMT="$(SIM_NETLIST_RANDOM_INIT_FMT)" \
	  dv/regress.sh $(BUILD_DIR)/gls/$*/gls.list

$(BUILDS:%=xstart-%): xstart-%:
	dv/gls/check_outputs.sh
	dv/gls/filelist.sh $* $(BUILD_DIR)/syn/$*/pln_top.v $(BUILD_DIR)/gls/$*
	$(call gate_list,dv/gls/xstart.list,$*,$(BUILD_DIR)/gls/$*/xstart.list)
	FILELIST_DIR=$(BUILD_DIR)/gls/$* TB_FILELIST=dv/gls/tb_xstart.f REGRESS_OUT=$(BUILD_DIR)/gls/$*/xstart \
	  JOBS=1 SIM_TIMEOUT=$(GLS_TIMEOUT) SIM_RANDOM_INIT_FMT= dv/regress.sh $(BUILD_DIR)/gls/$*/xstart.list

# MUTATION CHECK
.PHONY: mutants
mutants:
	dv/mutants/run.sh

# FORMAL
# SymbiYosys proofs of dv/formal/proofs.list at the formal size.
.PHONY: formal
formal:
	dv/formal/run.sh

# COVERAGE
# Line and branch coverage of the RTL and the cover points, under Verilator.
.PHONY: coverage
coverage:
	dv/coverage.sh

# MODEL SELF-TEST
# The reference model on its own, ahead of the tests that use it.
.PHONY: model-selftest
model-selftest:
	mkdir -p $(BUILD_DIR)/model
	gcc -O2 -std=c99 -Wall -o $(BUILD_DIR)/model/selftest dv/model/*.c
	$(BUILD_DIR)/model/selftest

# MODEL CHECKS
# Murphi models of the queue protocol and the completion pipeline, outside CI.
.PHONY: model
model:
	dv/model_check/run.sh
