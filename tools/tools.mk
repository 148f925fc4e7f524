# =============================================================================
# tools.mk : commands of the simulator, synthesis, router and checker
# =============================================================================

# Simulator
SIM            ?= poppy
SIM_THREADS    ?= 1
SIM_FLAGS      ?= --threads $(SIM_THREADS)
# $(call sim_run,FILELIST,TOP,SEED,PLUSARGS,LOG)
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(SIM_FLAGS) $(4) > $(5) 2>&1
# $(call sim_run_random,FILELIST,TOP,SEED,PLUSARGS,LOG,MODULE): random two-state start
sim_run_random = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(SIM_FLAGS) --two-state=random:$(3) --two-state-module $(6) $(4) > $(5) 2>&1

# A build error of the simulator, as against a failed check at run time
SIM_BUILD_ERROR = ^[^ ]+:[0-9]+: error:

# Synthesis
SYN            ?= gatesyn
SYN_THREADS    ?= $(shell nproc)
# $(call syn_elab,FILELIST,TOP,LOG)
syn_elab = $(SYN) lint --top $(2) --rules chip --no-latches -f $(1) > $(3) 2>&1
# $(call syn_run,FILELIST,TOP,SDC,NETLIST,STATS,LOG,LIBS,LEF,DEFINES)
syn_run = $(SYN) --top $(2) $(foreach lib,$(7),--lib $(lib)) --lef $(8) --sdc $(3) \
          --same-polarity --threads $(SYN_THREADS) $(9) --stat $(5) -o $(4) -f $(1) > $(6) 2>&1
# Lines of a synthesis log that carry the figures
SYN_FIGURES    = FLOW-040|FLOW-041|FLOW-042
# Lines of a synthesis log that mean failure
SYN_ERRORS     = ^Error|^ERROR|error:

# Router and equivalence
PNR            ?= laypnr
EQ             ?= eqcheck
