# Placid-NVMe build, lint and test targets.

include tools/tools.mk

BUILDS := large small
BUILD_DIR := build

.PHONY: all lint test elab ci $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab

ci: lint test elab

lint: $(BUILDS:%=lint-%)

lint-%:
	verilator --lint-only -Wall -Wno-fatal --assert -f rtl/pln_$*.f --top-module pln_top 2>&1 | tee $(BUILD_DIR)/lint-$*.verilator.txt; \
	  ! grep -q '^%\(Warning\|Error\)' $(BUILD_DIR)/lint-$*.verilator.txt
	slang -f rtl/pln_$*.f --top pln_top -Weverything -Wno-unused-but-set-variable --error-limit=50 -q

test:
	dv/regress.sh

elab: $(BUILDS:%=elab-%)

elab-%:
	$(call elab_cmd,rtl/pln_$*.f)

$(shell mkdir -p $(BUILD_DIR))
