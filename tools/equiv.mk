# Equivalence of the routed netlist with the RTL, in two eqcheck jobs that
# must both exit 0:
#   rtl     the reference that gatesyn writes from the RTL against the
#           synthesized netlist, with the stages of synthesis as hints
#   layout  the synthesized netlist against the routed one, register by register
# Macros are compared at their pins in both.
EQ_TOOL ?= eqcheck
EQ_THREADS ?= 3
EQ_BUDGET ?= 3600

eq_routed = $(BUILD_DIR)/pnr/$(1)/results/asap7/pln_$(1)/base/6_final.v
eq_synth = $(BUILD_DIR)/syn/$(1)/pln_top.v
eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_comma := ,
eq_quote = [$(subst $(eq_space),$(eq_comma) ,$(patsubst %,'%',$(1)))]

define eq_common
echo "verilog_design1_top: 'pln_top'"; \
echo "verilog_design2_top: 'pln_top'"; \
echo "liberty_files: $(call eq_quote,$(abspath $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)))"; \
echo "clock: ['clk']"; \
echo "threads: $(EQ_THREADS)"; \
echo "budget_wall_s: $(EQ_BUDGET)"; \
echo "report_json: 'report.json'"
endef

# eqcheck refuses inputs in its working folder and paths through links, so
# each job gets its inputs copied one folder below.
define eq_run
echo "equivalence: $(2) job, log in $(1)/equiv.log"; \
cd $(1) && $(EQ_TOOL) --config job.yaml > equiv.log 2>&1; \
status=$$?; grep -h 'Verdict' equiv.log | tail -1; \
if [ $$status -ne 0 ]; then echo "equivalence: no proof in the $(2) job (exit $$status)"; exit 1; fi
endef

equiv-%:
	rm -rf $(BUILD_DIR)/equiv/$*
	mkdir -p $(BUILD_DIR)/equiv/$*/rtl/in $(BUILD_DIR)/equiv/$*/layout/in
	@test -f $(call eq_synth,$*) || { echo "equivalence: no netlist $(call eq_synth,$*)"; exit 1; }
	@test -d $(BUILD_DIR)/syn/$*/stages || { echo "equivalence: no stages in $(BUILD_DIR)/syn/$*"; exit 1; }
	@test -f $(call eq_routed,$*) || { echo "equivalence: no routed netlist $(call eq_routed,$*)"; exit 1; }

	$(SYN_TOOL) ref --top pln_top $(addprefix --lib ,$(SYN_MACRO_LIBS)) $(call syn_params,$*) --hierarchical \
	  --findings $(BUILD_DIR)/equiv/$*/rtl/in/findings.txt -o $(BUILD_DIR)/equiv/$*/rtl/in/ref.v $(SYN_FILES) \
	  > $(BUILD_DIR)/equiv/$*/rtl/ref.log 2>&1 || { tail -20 $(BUILD_DIR)/equiv/$*/rtl/ref.log; exit 1; }
	cp $(call eq_synth,$*) $(BUILD_DIR)/equiv/$*/rtl/in/net.v
	cp -r $(BUILD_DIR)/syn/$*/stages $(BUILD_DIR)/equiv/$*/rtl/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "hints: ['in/stages']"; \
	  $(eq_common); \
	} > $(BUILD_DIR)/equiv/$*/rtl/job.yaml

	cp $(call eq_synth,$*) $(BUILD_DIR)/equiv/$*/layout/in/synth.v
	cp $(call eq_routed,$*) $(BUILD_DIR)/equiv/$*/layout/in/routed.v
	{ echo "input_paths: ['in/synth.v', 'in/routed.v']"; \
	  echo "registers: paired"; \
	  $(eq_common); \
	} > $(BUILD_DIR)/equiv/$*/layout/job.yaml

	@$(call eq_run,$(BUILD_DIR)/equiv/$*/rtl,rtl)
	@$(call eq_run,$(BUILD_DIR)/equiv/$*/layout,layout)
	@echo "equivalence: the routed $* netlist equals the RTL"
