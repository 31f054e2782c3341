SYN_TOOL ?= gatesyn
SYN_THREADS ?= 4
SYN_REBUILD ?= none
SYN_PLATFORM = $(FLOW_HOME)/platforms/asap7

# LIBRARIES
# ASAP7 RVT cells at the slow corner, then the macros that rtl/macros models.
SYN_CELL_LIBS = $(addprefix $(SYN_PLATFORM)/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS = $(patsubst rtl/macros/%.sv,$(SYN_PLATFORM)/lib/NLDM/%.lib,$(wildcard rtl/macros/*.sv))
SYN_LEFS = $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef $(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(patsubst rtl/macros/%.sv,$(SYN_PLATFORM)/lef/%.lef,$(wildcard rtl/macros/*.sv))

# The cells that the platform bars from its own flow.
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# SOURCES
SYN_UNITS = $(filter-out pkg if common macros chk,$(patsubst rtl/%/,%,$(wildcard rtl/*/)))
SYN_FILES = rtl/pkg/pln_pkg.sv $(wildcard rtl/if/*.sv rtl/common/*.sv rtl/macros/*.sv) \
  $(foreach unit,$(SYN_UNITS),$(wildcard rtl/$(unit)/*.sv)) rtl/pln_top.sv

# Each unit is kept, and so is the protection engine, whose share of the area is budgeted.
SYN_KEEP = $(addprefix pln_,$(SYN_UNITS)) pln_pi_engine

# The parameters of a build are those of its file list.
syn_params = $(shell grep -h '^-G' rtl/pln_$(1).f)

synth-%: syn/constraints.sdc tools/synth.tcl
	mkdir -p $(BUILD_DIR)/syn/$*
	@echo synthesis of the $* build, log in $(BUILD_DIR)/syn/$*/synth.log
	@SYN_OUT=$(BUILD_DIR)/syn/$* SYN_SDC=syn/constraints.sdc SYN_THREADS=$(SYN_THREADS) SYN_REBUILD="$(SYN_REBUILD)" \
	SYN_CELL_LIBS="$(SYN_CELL_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" SYN_LEFS="$(SYN_LEFS)" \
	SYN_DONT_USE="$(SYN_DONT_USE)" SYN_KEEP="$(SYN_KEEP)" SYN_FILES="$(SYN_FILES)" \
	SYN_PARAMS="$(call syn_params,$*)" \
	  $(SYN_TOOL) tools/synth.tcl > $(BUILD_DIR)/syn/$*/synth.log 2>&1 || { tail -20 $(BUILD_DIR)/syn/$*/synth.log; exit 1; }
	@cat $(BUILD_DIR)/syn/$*/summary.txt
