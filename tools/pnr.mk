# Layout: the OpenROAD flow scripts, with laypnr in place of openroad, from
# the netlist that gatesyn writes in tools/synth.tcl.
PNR_EXE ?= /usr/local/bin/laypnr
pnr_tool_vars = OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(BUILD_DIR)/syn/$(1)/pln_top.v)

# Opens and dead ends of the routed wires, counted by laypnr on the final
# database into a file that holds the count alone.
pnr_wiring_cmd = PNR_ODB=$(1) PNR_WIRING_OUT=$(2) $(PNR_EXE) -exit -no_init -threads 1 tools/wiring.tcl > $(basename $(2)).log 2>&1
