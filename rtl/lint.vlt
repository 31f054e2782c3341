`verilator_config

// The package holds every code and limit of the specification, including
// those of units and features that a build does not use.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/pln_pkg.sv"

// CC.IOSQES and CC.IOCQES are stored for the host and not checked.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pln_bar_if.sv" -match "*'cc'[20:13]*"

// ASQ and ACQ are page aligned, so their low 12 bits are always zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pln_ctrl_if.sv" -match "*'asq'[11:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pln_ctrl_if.sv" -match "*'acq'[11:0]*"

// Abort and AER completions come from the error unit, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pln_cpl_if.sv" -match "*'err_ready'*"

// List reads have a fixed length, so the walker counts beats instead.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pln_dma_if.sv" -match "*'lrsp_last'*"

// Identifier fields are sized for the large build, so the small build leaves
// their upper bits and the entries of absent queues unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pln_queue_if.sv" -match "*'cq_room'[64:9]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pln_ctx_if.sv" -match "*_ctx'[8:6]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pln_err_if.sv" -match "*'ent_rd_ctx'[8:6]*"
