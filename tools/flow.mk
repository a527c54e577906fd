# Commands of the simulator, synthesis, router and equivalence checker.

SIM := poppy sim
SIM_CACHE = --cache $(BUILD)/sim_cache
# The test step and the mutants run one simulation per core. Left to its default of
# one thread per core, each run on a full machine waits on its slowest thread.
# Poppy compiles the design on its build threads while the run goes on, one per
# core by default, and at the maximum set that costs more processor time than
# most tests, so a run gets one build thread. A short run then ends before the
# compilation does. The count saturation tests at the maximum set run slower
# code for longer and take 10 to 40 % more processor time. With no build thread
# the run is slower than with the default.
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
