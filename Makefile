# Manukau-HN build and check targets. Tool commands live in tools/flow.mk.

BUILD ?= build
SEED ?= 1
.DEFAULT_GOAL := all
include tools/flow.mk
include tools/synth.mk

CFG_default :=
CFG_min := NUM_CA=8 NUM_IO=1 NUM_PTRS=1 NUM_TRK=16 NUM_SETS=64 NUM_WAYS=4 MAX_RD=14
CFG_max := NUM_CA=256 NUM_IO=16 NUM_PTRS=8 NUM_TRK=128 NUM_SETS=4096 NUM_WAYS=16 MAX_RD=126
CFG_pnr := NUM_TRK=32 NUM_SETS=512 MAX_RD=30
CONFIGS := default min max
export CFG_default CFG_min CFG_max CFG_pnr

RTL_F := rtl/mkh_home.f
MACROS := $(wildcard dv/macros/*.v)

# step name, command: prints PASS or FAIL with the wall time, the load average at
# the end and the log's tail
define step
	@mkdir -p $(BUILD)/logs
	@start=$$(date +%s); if $(2) >$(BUILD)/logs/$(1).log 2>&1; then \
	  echo "PASS $(1) in $$(($$(date +%s) - start)) s, load $$(cut -d ' ' -f 1 /proc/loadavg)"; \
	else echo "FAIL $(1) after $$(($$(date +%s) - start)) s (log $(BUILD)/logs/$(1).log)"; \
	  tail -n 20 $(BUILD)/logs/$(1).log; exit 1; fi
endef

.PHONY: all ci lint test coarse-info elab model formal formal-enc formal-dir formal-dir-prove formal-dir-covers formal-dir-one formal-slots formal-fill formal-setq formal-return formal-sva \
  coverage coverage-build coverage-start coverage-wait coverage-runs formal-start formal-wait synth synth-unit synth-pnr \
  pnr pnr-summary mutants clean

all: ci

# The coverage build and the proofs keep a few cores busy for a long time, so
# make ci starts them beside the test step and takes their results later.
ci: lint coverage-start formal-start test elab mutants coverage-wait coverage-runs formal-wait

# LINT
lint: $(addprefix lint-,$(CONFIGS))

lint-%:
	$(call step,lint-verilator-$*,verilator --lint-only -Wall --top-module mkh_home \
	  -f $(RTL_F) $(MACROS) $(addprefix -G,$(CFG_$*)))
	$(call step,lint-slang-$*,slang -q --top mkh_home -f $(RTL_F) $(MACROS) \
	  $(addprefix -G ,$(CFG_$*)))

# TEST
test:
	@SIM="$(SIM) $(SIM_THREADS)" SIM_CACHE="$(SIM_CACHE)" SIM_RANDOM_STATE="$(SIM_RANDOM_STATE_FMT)" \
	  BUILD=$(BUILD) dv/regress.sh dv/regress.list

# COARSE-VECTOR SNOOP COST
# Snoops and cycles per invalidation of overflowed entries in each overflow mode, at the
# default set. The run has a folder of its own, so it leaves the results of make test alone.
coarse-info:
	@mkdir -p $(BUILD)/coarse-info
	@echo "top top_coarse_snoop_cost default $(SEED)" >$(BUILD)/coarse-info/run.list
	@SIM="$(SIM) $(SIM_THREADS)" SIM_CACHE="$(SIM_CACHE)" SIM_RANDOM_STATE="$(SIM_RANDOM_STATE_FMT)" \
	  BUILD=$(BUILD)/coarse-info JOBS=1 dv/regress.sh $(BUILD)/coarse-info/run.list >$(BUILD)/coarse-info/run.txt; \
	  rc=$$?; grep '^PASS\|^FAIL\|^  ' $(BUILD)/coarse-info/run.txt | grep -v '^  *[0-9]'; \
	  sed -n '/^coarse snoop cost/,/^$$/p' $(BUILD)/coarse-info/regress/top.top_coarse_snoop_cost.default.$(SEED).log; \
	  exit $$rc

# ELAB
elab: $(addprefix elab-,$(CONFIGS))

elab-%:
	$(call step,elab-$*,$(ELAB) $(ELAB_OPTS) $(addprefix --ours ,$(MACROS)) -f $(RTL_F) \
	  $(addprefix -G,$(CFG_$*)))

clean:
	rm -rf $(BUILD)

# COVERAGE
# Line, branch and cover-bin coverage of the top-level tests at the default set,
# with Verilator running the same testbench.
# Each invocation writes a folder of its own, so two runs cannot mix their files.
# A folder whose marker names a live make is a run in progress, and the step stops.
MAKE_PID := $(shell echo $$PPID)
COV_RUN := $(shell date +%Y%m%d-%H%M%S)-$(MAKE_PID)
COV_DIR ?= $(BUILD)/coverage/$(COV_RUN)
# Verilator inlines every task into its caller, and a coroutine cannot be split
# into smaller functions. The test dispatchers and the most called helpers are
# therefore marked no_inline_task in the testbench, which keeps each suite's
# tests in a coroutine of its own that compiles at -O1.
COV_FLAGS := --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
  -Wno-MULTIDRIVEN --top-module tb_home --output-split 4000 --output-split-cfuncs 400 \
  -MAKEFLAGS OPT_FAST=-O1 dv/coverage.vlt

# Compiler jobs of the coverage build. Beside the test step each job can take
# up to 2 GB next to eight simulations of 1.5 GB at the maximum set, so make ci
# gives the build a quarter of the cores to stay inside the machine's memory.
COV_BUILD_JOBS ?= $(shell nproc)
COV_BESIDE_JOBS := $(shell n=$$(nproc); echo $$(( n > 4 ? n / 4 : 1 )))

# step name, command: as step, with the log in the run's folder
define cov_step
	@if $(2) >$(COV_DIR)/$(1).log 2>&1; then echo "PASS $(1)"; \
	else echo "FAIL $(1) (log $(COV_DIR)/$(1).log)"; tail -n 20 $(COV_DIR)/$(1).log; exit 1; fi
endef

# Claims the run's folder for this make, or stops where another live make holds it.
define cov_claim
	@mkdir -p $(COV_DIR)/obj $(BUILD)/coverage
	@if ! (set -C; echo $(MAKE_PID) >$(COV_DIR)/running) 2>/dev/null; then \
	  holder=$$(cat $(COV_DIR)/running); \
	  if [ "$$holder" != $(MAKE_PID) ] && kill -0 "$$holder" 2>/dev/null; then \
	    echo "FAIL coverage: $(COV_DIR) holds a run in progress (make $$holder)"; exit 1; fi; \
	  echo $(MAKE_PID) >$(COV_DIR)/running; fi
endef

# coverage-runs takes the COV_DIR of a finished coverage-build
coverage:
	@$(MAKE) --no-print-directory coverage-build COV_DIR=$(COV_DIR)
	@$(MAKE) --no-print-directory coverage-runs COV_DIR=$(COV_DIR)

coverage-build:
	$(cov_claim)
	@ln -sfn $(abspath $(COV_DIR)) $(BUILD)/coverage/latest
	@echo "coverage folder $(COV_DIR)"
	$(call cov_step,coverage-build,verilator $(COV_FLAGS) -j $(COV_BUILD_JOBS) -f dv/tb/tb.f dv/model/mkh_ref.c \
	  -Mdir $(COV_DIR)/obj -o tb_home)
	@rm -f $(COV_DIR)/running

coverage-start:
	@mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory coverage-build COV_DIR=$(COV_DIR) COV_BUILD_JOBS=$(COV_BESIDE_JOBS) \
	  >$(COV_DIR)/build-step.txt 2>&1 & \
	  echo $$! >$(COV_DIR)/build.pid

coverage-wait:
	@pid=$$(cat $(COV_DIR)/build.pid 2>/dev/null) || { echo "FAIL coverage-build: not started"; exit 1; }; \
	  while kill -0 "$$pid" 2>/dev/null; do sleep 5; done
	@cat $(COV_DIR)/build-step.txt
	@grep -q '^PASS coverage-build' $(COV_DIR)/build-step.txt || { grep -q '^FAIL' $(COV_DIR)/build-step.txt || \
	  echo "FAIL coverage-build: no result (log $(COV_DIR)/build-step.txt)"; exit 1; }

coverage-runs:
	$(cov_claim)
	$(call cov_step,coverage-runs,dv/coverage_run.sh dv/regress.list $(COV_DIR)/obj/tb_home $(COV_DIR))
	@cat $(COV_DIR)/longest.txt
	$(call cov_step,coverage-report,python3 dv/coverage.py $(COV_DIR)/merged.dat $(COV_DIR)/merged.info \
	  dv/coverage_exclusions.tsv 90)
	@cat $(COV_DIR)/coverage-report.log
	@rm -f $(COV_DIR)/running

# LAYOUT FIGURES
# Reads the reports of make pnr. Fails on a missing or unparsed report, a router
# violation, an unrouted net or negative slack at any corner.
PNR_CORNERS := $(shell sed -n 's/^export CORNERS = //p' syn/config.mk)

pnr-summary:
	@python3 syn/pnr_summary.py $(SYN_DIR)/pnr/flow "$(PNR_CORNERS)"

# MUTANTS
# Deliberate test bugs from dv/mutants/table.tsv, for the units listed in dv/mutants/units.txt.
mutants:
	@SIM="$(SIM) $(SIM_THREADS)" SIM_CACHE="$(SIM_CACHE)" SIM_RANDOM_STATE="$(SIM_RANDOM_STATE_FMT)" \
	  BUILD=$(BUILD) dv/mutants/run.sh dv/mutants/table.tsv dv/mutants/units.txt

# MODELS (outside CI)
MODELS := protocol protocol-stash protocol-coarse protocol-clear-group pipeline pipeline-live pipeline-stash pipeline-coarse pipeline-coarse-live setq

model: $(addprefix model-,$(MODELS))

# Four verifier threads, states kept unpacked and no scalarset schedules in the
# traces, which trades memory and trace readability for speed.
MODEL_THREADS ?= 4
MODEL_TIMEOUT ?= 300
RUMUR_FLAGS := --threads $(MODEL_THREADS) --pack-state off --scalarset-schedules off

# The liveness pass runs in one thread, so the pipeline model runs at three
# lines with its drain property off and again at a smaller size with it on.
# Cache stashing and the coarse entries get runs of their own, cut elsewhere
# to fit the time limit. The release 1.1 pipeline runs have two agents, no
# ReadUnique and counted overflow only, and the coarse pipeline runs have three
# agents in two groups. The protocol model's coarse runs are at two pointers and
# at one pointer with a clear group.
# A size edit is a sed script, and a run fails if it changes no line.
MODEL_SOURCE_protocol-stash := protocol
MODEL_SOURCE_protocol-coarse := protocol
MODEL_SOURCE_protocol-clear-group := protocol
MODEL_SOURCE_pipeline-live := pipeline
MODEL_SOURCE_pipeline-stash := pipeline
MODEL_SOURCE_pipeline-coarse := pipeline
MODEL_SOURCE_pipeline-coarse-live := pipeline
PIPELINE_COUNTED := s/^\(  COARSE:\).*/\1 false;/;s/^\(  UNIQUE:\).*/\1 false;/
MODEL_EDIT_protocol := s/^\(  WRITE_STASH:\).*/\1 false;/;s/^\(  COARSE:\).*/\1 false;/
MODEL_EDIT_protocol-stash := s/^\(  CA_ATOMICS:\).*/\1 false;/;s/^\(  READ_ONCE:\).*/\1 false;/;s/^\(  WRITE_PARTIAL:\).*/\1 false;/;s/^\(  STASH_FULL:\).*/\1 false;/;s/^\(  COARSE:\).*/\1 false;/
MODEL_EDIT_protocol-coarse := s/^\(  WRITE_STASH:\).*/\1 false;/;s/^\(  GROUP_COUNT:\).*/\1 1;/;s/^\(  CA_ATOMICS:\).*/\1 false;/;s/^\(  READ_ONCE:\).*/\1 false;/
MODEL_EDIT_protocol-clear-group := s/^\(  WRITE_STASH:\).*/\1 false;/;s/^\(  PTR_COUNT:\).*/\1 1;/;s/^\(  CA_ATOMICS:\).*/\1 false;/;s/^\(  READ_ONCE:\).*/\1 false;/;s/^\(  WRITE_PARTIAL:\).*/\1 false;/
MODEL_EDIT_pipeline := $(PIPELINE_COUNTED);s/^\(  AGENT_COUNT:\).*/\1 2;/;s/^\(  DRAIN_CHECK:\).*/\1 false;/;s/^\(  STASH:\).*/\1 false;/
MODEL_EDIT_pipeline-live := $(PIPELINE_COUNTED);s/^\(  AGENT_COUNT:\).*/\1 2;/;s/^\(  LINE_COUNT:\).*/\1 2;/
MODEL_EDIT_pipeline-stash := $(PIPELINE_COUNTED);s/^\(  AGENT_COUNT:\).*/\1 1;/;s/^\(  ATOMICS:\).*/\1 false;/
MODEL_EDIT_pipeline-coarse := s/^\(  LINE_COUNT:\).*/\1 2;/;s/^\(  COARSE_ONLY:\).*/\1 true;/;s/^\(  UNIQUE:\).*/\1 false;/;s/^\(  DRAIN_CHECK:\).*/\1 false;/;s/^\(  STASH:\).*/\1 false;/;s/^\(  ATOMICS:\).*/\1 false;/
MODEL_EDIT_pipeline-coarse-live := s/^\(  LINE_COUNT:\).*/\1 1;/

model-%:
	@command -v rumur >/dev/null || { echo "FAIL model-$*: rumur is not installed (Debian package rumur)"; exit 1; }
	@mkdir -p $(BUILD)/model
	sed -e '$(MODEL_EDIT_$*)' model/$(or $(MODEL_SOURCE_$*),$*).m >$(BUILD)/model/$*.m
	@test -z '$(MODEL_EDIT_$*)' || ! cmp -s model/$(or $(MODEL_SOURCE_$*),$*).m $(BUILD)/model/$*.m \
	  || { echo "FAIL model-$*: the size edit changed no line"; exit 1; }
	rumur $(RUMUR_FLAGS) --output $(BUILD)/model/$*.c $(BUILD)/model/$*.m
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	$(call step,model-$*,timeout $(MODEL_TIMEOUT) $(BUILD)/model/$*)

# FORMAL
# Each job stops at FORMAL_TIMEOUT seconds of processor time, or four times as
# much wall time, and then fails (dv/run_limited.sh). The groups are separate
# targets, so make -j can run them side by side.
FORMAL_TIMEOUT ?= 1800
FORMAL_SBY = TMPDIR=/tmp dv/run_limited.sh $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$(1) formal/$(2).sby $(3)

formal: formal-enc formal-dir formal-dir-one formal-slots formal-fill formal-setq formal-return formal-sva

# The groups run side by side, and the step fails unless the sub-make passes.
FORMAL_BG := $(BUILD)/formal-bg

formal-start:
	@mkdir -p $(FORMAL_BG)
	@rm -f $(FORMAL_BG)/rc
	@( $(MAKE) --no-print-directory -k -j8 formal >$(FORMAL_BG)/steps.txt 2>&1; echo $$? >$(FORMAL_BG)/rc ) & \
	  echo $$! >$(FORMAL_BG)/pid

formal-wait:
	@pid=$$(cat $(FORMAL_BG)/pid 2>/dev/null) || { echo "FAIL formal: not started"; exit 1; }; \
	  while kill -0 "$$pid" 2>/dev/null; do sleep 5; done
	@cat $(FORMAL_BG)/steps.txt
	@test "$$(cat $(FORMAL_BG)/rc 2>/dev/null)" = 0 || { grep -q '^FAIL' $(FORMAL_BG)/steps.txt || \
	  echo "FAIL formal: no result (log $(FORMAL_BG)/steps.txt)"; exit 1; }

formal-enc:
	$(call step,formal-sharer-enc-prove,$(call FORMAL_SBY,sharer_enc_prove,sharer_enc,prove))
	$(call step,formal-sharer-enc-cover,$(call FORMAL_SBY,sharer_enc_cover,sharer_enc,cover))
	$(call step,formal-sharer-enc-prove-one,$(call FORMAL_SBY,sharer_enc_prove_one,sharer_enc,prove_one))
	$(call step,formal-sharer-enc-cover-one,$(call FORMAL_SBY,sharer_enc_cover_one,sharer_enc,cover_one))
	$(call step,formal-sharer-enc-prove-odd,$(call FORMAL_SBY,sharer_enc_prove_odd,sharer_enc,prove_odd))
	$(call step,formal-sharer-enc-cover-odd,$(call FORMAL_SBY,sharer_enc_cover_odd,sharer_enc,cover_odd))

formal-dir: formal-dir-prove formal-dir-covers

formal-dir-prove:
	$(call step,formal-dir-induct,$(call FORMAL_SBY,dir_induct,dir,induct))

formal-dir-covers:
	$(call step,formal-dir-cover,$(call FORMAL_SBY,dir_cover,dir,cover))
	$(call step,formal-dir-cover-victim,$(call FORMAL_SBY,dir_cover_victim,dir,cover_victim))
	$(call step,formal-dir-cover-held,$(call FORMAL_SBY,dir_cover_held,dir,cover_held))
	$(call step,formal-dir-cover-race,$(call FORMAL_SBY,dir_cover_race,dir,cover_race))
	$(call step,formal-dir-cover-coarse,$(call FORMAL_SBY,dir_cover_coarse,dir,cover_coarse))

# one pointer, where a coarse entry can leave a group clear
formal-dir-one:
	$(call step,formal-dir-induct-one,$(call FORMAL_SBY,dir_induct_one,dir,induct_one))
	$(call step,formal-dir-cover-one,$(call FORMAL_SBY,dir_cover_one,dir,cover_one))

formal-slots:
	$(call step,formal-amo-slots-pair,$(call FORMAL_SBY,amo_slots_pair,amo_slots,pair))
	$(call step,formal-amo-slots-prove,$(call FORMAL_SBY,amo_slots_prove,amo_slots,prove))
	$(call step,formal-amo-slots-cover,$(call FORMAL_SBY,amo_slots_cover,amo_slots,cover))

formal-fill:
	$(call step,formal-fill-queue-bmc,$(call FORMAL_SBY,fill_queue_bmc,fill_queue,bmc))
	$(call step,formal-fill-queue-cover,$(call FORMAL_SBY,fill_queue_cover,fill_queue,cover))

formal-return:
	$(call step,formal-amo-return-home,$(call FORMAL_SBY,amo_return_home,mutants/amo_read_return,home))
	$(call step,formal-amo-return-data,$(call FORMAL_SBY,amo_return_data,mutants/amo_read_return,data))
	$(call step,formal-amo-return-home-cover,$(call FORMAL_SBY,amo_return_home_cover,mutants/amo_read_return,home_cover))
	$(call step,formal-amo-return-data-cover,$(call FORMAL_SBY,amo_return_data_cover,mutants/amo_read_return,data_cover))

formal-setq:
	$(call step,formal-set-queue-induct,$(call FORMAL_SBY,setq_induct,setq,induct))
	$(call step,formal-set-queue-cover,$(call FORMAL_SBY,setq_cover,setq,cover))

formal-sva:
	$(call step,formal-sva-1,$(SIM) $(SIM_THREADS) $(SIM_CACHE) -f formal/tb_formal.f $(SIM_TOP) tb_formal $(SIM_SEED) 1)
	$(call step,formal-sva-2,$(SIM) $(SIM_THREADS) $(SIM_CACHE) -f formal/tb_formal.f $(SIM_TOP) tb_formal $(SIM_SEED) 2)
	$(call step,formal-sva-3,$(SIM) $(SIM_THREADS) $(SIM_CACHE) -f formal/tb_formal.f $(SIM_TOP) tb_formal $(SIM_SEED) 3)
