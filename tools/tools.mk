# Simulation, synthesis and equivalence commands of this team's flow.

# Simulator: command prefix, seed option and random start state of the design.
export SIM ?= poppy sim
export SIM_SEED_FMT = --seed %s
export SIM_RANDOM_INIT_FMT = --two-state=random:%s --two-state-module pln_top

# Structural elaboration: no latch, loop, undriven or multiply driven net.
ELAB_TOOL ?= gatesyn
define elab_cmd
$(ELAB_TOOL) lint --top pln_top --rules chip --no-latches -f $(1)
endef

# Gate-level runs leave out the timing blocks of the cell models.
export SIM_NETLIST_OPTS = -nospecify

# A random start of the netlist's registers, which are the cells' sequential tables.
export SIM_NETLIST_RANDOM_INIT_FMT = -initreg random:%s
