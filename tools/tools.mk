# Simulation, synthesis and equivalence commands of this team's flow.

SIM ?= poppy sim
SIM_SEED_OPT = --seed $(1)
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module pln_top

# Structural elaboration: no latch, loop, undriven or multiply driven net.
ELAB_TOOL ?= gatesyn
define elab_cmd
$(ELAB_TOOL) lint --top pln_top --rules chip --no-latches -f $(1)
endef

export SIM
export SIM_RANDOM_INIT_FMT = --two-state=random:%s --two-state-module pln_top
