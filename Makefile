# Placid-NVMe build, lint and test targets.

include tools/tools.mk

BUILDS := large small
BUILD_DIR := build

# Width casts that are needed at other parameter values look useless at one,
# and a default in a unique case is kept on purpose for unknown selects.
SLANG_WARN := -Wextra -Wno-useless-cast -Wno-case-redundant-default --error-limit=50 -Werror

.PHONY: all lint test perf elab ci $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab

ci: lint test elab

lint: $(BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%:
	verilator --lint-only -Wall --assert rtl/lint.vlt -f rtl/pln_$*.f --top-module pln_top
	slang -f rtl/pln_$*.f --top pln_top $(SLANG_WARN)
	slang -f rtl/pln_$*.f -f rtl/pln_chk.f --top pln_top -q
	verilator --lint-only --assert -Wno-fatal -Werror-IMPLICIT -Werror-PINMISSING rtl/lint.vlt \
	  -f rtl/pln_$*.f -f rtl/pln_chk.f --top-module pln_top

test:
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

.PHONY: pnr $(BUILDS:%=pnr-%)
pnr: $(BUILDS:%=pnr-%)

$(BUILDS:%=pnr-%): pnr-%: synth-%
	mkdir -p $(BUILD_DIR)/pnr/$*
	# The flow's stages run one after another, and under make -j its floorplan
	# step can start before the netlist step has written its files.
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD_DIR)/pnr/$* PNR_BUILD=$* NUM_CORES=$(PNR_CORES) \
	  $(call pnr_tool_vars,$*) finish > $(BUILD_DIR)/pnr/$*/flow.log 2>&1 || { tail -30 $(BUILD_DIR)/pnr/$*/flow.log; exit 1; }
	python3 syn/pnr/summary.py $(BUILD_DIR)/pnr/$* pln_$* > $(BUILD_DIR)/pnr/$*/summary.txt; \
	  status=$$?; cat $(BUILD_DIR)/pnr/$*/summary.txt; exit $$status

# MUTATION CHECK
# CI runs the rows of the units whose rows are all killed or proved equivalent.
MUTANT_UNITS_CI := ctrl queue fetch decode xfer dma stage pi cpl intr mbox err

.PHONY: mutants mutants-ci
mutants:
	dv/mutants/run.sh

mutants-ci:
	dv/mutants/run.sh $(MUTANT_UNITS_CI)

# FORMAL
# SymbiYosys proofs of dv/formal/proofs.list at the formal size, outside CI for now.
.PHONY: formal
formal:
	dv/formal/run.sh

# COVERAGE
# Line and branch coverage of the RTL under Verilator, outside CI for now.
.PHONY: coverage
coverage:
	dv/coverage.sh

# MODEL CHECKS
# Murphi models of the queue protocol and the completion pipeline, outside CI.
.PHONY: model
model:
	dv/model_check/run.sh
