# Equivalence of the routed netlist with the RTL: gatesyn writes the reference
# and eqcheck proves the netlist against it, macros compared at their pins.
EQ_TOOL ?= eqcheck
EQ_THREADS ?= 3
EQ_BUDGET ?= 3600

eq_netlist = $(BUILD_DIR)/pnr/$(1)/results/asap7/pln_$(1)/base/6_final.v
eq_quote = [$(subst $(eq_space),$(eq_comma) ,$(patsubst %,'%',$(1)))]
eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_comma := ,

# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below.
equiv-%:
	rm -rf $(BUILD_DIR)/equiv/$*
	mkdir -p $(BUILD_DIR)/equiv/$*/in
	@test -f $(call eq_netlist,$*) || { echo "equivalence: no routed netlist $(call eq_netlist,$*)"; exit 1; }
	cp $(call eq_netlist,$*) $(BUILD_DIR)/equiv/$*/in/net.v
	if [ -d $(BUILD_DIR)/syn/$*/stages ]; then cp -r $(BUILD_DIR)/syn/$*/stages $(BUILD_DIR)/equiv/$*/in/stages; fi
	$(SYN_TOOL) ref --top pln_top $(addprefix --lib ,$(SYN_MACRO_LIBS)) $(call syn_params,$*) --hierarchical \
	  --findings $(BUILD_DIR)/equiv/$*/in/findings.txt -o $(BUILD_DIR)/equiv/$*/in/ref.v $(SYN_FILES) \
	  > $(BUILD_DIR)/equiv/$*/ref.log 2>&1 || { tail -20 $(BUILD_DIR)/equiv/$*/ref.log; exit 1; }
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'pln_top'"; \
	  echo "verilog_design2_top: 'pln_top'"; \
	  echo "liberty_files: $(call eq_quote,$(abspath $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)))"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  if [ -d $(BUILD_DIR)/equiv/$*/in/stages ]; then echo "hints: ['in/stages']"; fi; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET)"; \
	  echo "report_json: 'report.json'"; \
	} > $(BUILD_DIR)/equiv/$*/job.yaml
	@echo equivalence of the routed $* build, log in $(BUILD_DIR)/equiv/$*/equiv.log
	@cd $(BUILD_DIR)/equiv/$* && $(EQ_TOOL) --config job.yaml > equiv.log 2>&1; \
	  status=$$?; tail -5 equiv.log; \
	  if [ $$status -eq 0 ]; then echo "equivalence: the routed $* netlist equals the RTL"; \
	  else echo "equivalence: no proof for the $* build (exit $$status)"; exit 1; fi
