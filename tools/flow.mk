# Commands of the simulator, synthesis, router and equivalence checker.

SIM := poppy sim
SIM_CACHE = --cache $(BUILD)/sim_cache
SIM_TOP = --top
SIM_SEED = --seed
SIM_PARAM = -G
SIM_RANDOM_STATE_FMT = --two-state=random:SEED --two-state-module mkh_home

ELAB := gatesyn lint
ELAB_OPTS := --top mkh_home --rules chip --no-latches

SYNTH := gatesyn
PNR_EXE := /usr/local/bin/laypnr
EQUIV := eqcheck
