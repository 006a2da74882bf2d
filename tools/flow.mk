# Commands of the simulator, synthesis, router and equivalence checker.
# The Makefile and the test runner reach them only through these variables.

SIM_CMD := poppy sim
SIM_SEED_OPT := --seed
SIM_TOP_OPT := --top
SIM_PARAM_OPT := -G
SIM_RANDINIT_OPT := --two-state=random:{seed} --two-state-module {dut}

ELAB_CMD := gatesyn lint --rules chip --no-latches
ELAB_TOP_OPT := --top
ELAB_PARAM_OPT := -G

export SIM_CMD SIM_SEED_OPT SIM_TOP_OPT SIM_PARAM_OPT SIM_RANDINIT_OPT

SIM_ELAB_CMD := poppy elab
export SIM_ELAB_CMD
