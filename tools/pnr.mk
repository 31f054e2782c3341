# Layout: the OpenROAD flow scripts, with laypnr in place of openroad, from
# the netlist that gatesyn writes in tools/synth.tcl.
PNR_EXE ?= /usr/local/bin/laypnr
pnr_tool_vars = OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(BUILD_DIR)/syn/$(1)/pln_top.v)
