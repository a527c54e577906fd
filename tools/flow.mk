# Commands of the simulator, synthesis, router and equivalence checker.

SIM := poppy sim
SIM_CACHE = --cache $(BUILD)/sim_cache
# The test step and the mutants run one simulation per core. Left to its default of
# one thread per core, each run on a full machine waits on its slowest thread.
# Poppy also keeps every build thread busy for the whole run, each taking about
# as much processor time as the simulation thread, so a run gets one. With none
# it runs on one thread at twice that processor time.
SIM_THREADS := --threads 1 --build-threads 1
SIM_TOP = --top
SIM_SEED = --seed
SIM_PARAM = -G
SIM_RANDOM_STATE_FMT = --two-state=random:SEED --two-state-module mkh_home

ELAB := gatesyn lint
ELAB_OPTS := --top mkh_home --rules chip --no-latches

SYNTH := gatesyn
PNR_EXE := /usr/local/bin/laypnr
EQUIV := eqcheck
