# =============================================================================
# tools.mk : team tool commands behind the generic make variables
# =============================================================================

# Simulation
SIM          ?= poppy sim
SIM_FLAGS    ?= --threads 1
SIM_SEED      = --seed
SIM_TOP       = --top

# Synthesis front end used as the elaboration check
ELAB         ?= gatesyn lint
ELAB_FLAGS   ?= --rules chip --no-latches
SYNTH        ?= gatesyn
ELAB_TRUSTED ?= --ours
