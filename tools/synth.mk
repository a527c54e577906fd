SYN_DIR ?= $(BUILD)/syn
SYN_SDC := syn/mkh_home.sdc
SYN_THREADS ?= 4
UNIT ?= mkh_mesh_port
FLOW_HOME ?= /opt/orfs/flow
comma := ,
empty :=
space := $(empty) $(empty)

# SYNTHESIS RUN
# $(1) top, $(2) output folder, $(3) top parameters, $(4) file list, $(5) sources,
# $(6) effort (medium if empty), $(7) folder of inner stages (none if empty)
define synth_run
	@mkdir -p $(2)
	@if SYNTH_TOP=$(1) SYNTH_OUT=$(2) SYNTH_PARAMS="$(3)" SYNTH_FILE_LIST="$(4)" \
	    SYNTH_SOURCES="$(5)" SYNTH_EFFORT=$(or $(6),medium) SYNTH_STAGES="$(7)" \
	    SYNTH_SDC=$(SYN_SDC) SYNTH_THREADS=$(SYN_THREADS) \
	    SYNTH_RTL_DIR=rtl PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	    $(SYNTH) tools/synth.tcl >$(2)/synth.log 2>&1; then :; \
	else echo "FAIL synth $(1) (log $(2)/synth.log)"; tail -n 20 $(2)/synth.log; exit 1; fi
	@cat $(2)/summary.txt
	@if grep -q '^timing met' $(2)/summary.txt; then echo "PASS synth $(1)"; \
	else echo "FAIL synth $(1): setup missed, paths in $(2)/paths.txt"; exit 1; fi
endef

.PHONY: synth synth-unit synth-pnr pnr equiv-pnr gates-pnr gates-pnr-reset

synth:
	$(call synth_run,mkh_home,$(SYN_DIR)/mkh_home,,$(RTL_F),)

synth-unit: $(addprefix synth-unit-,$(UNIT))

synth-unit-%:
	$(call synth_run,$*,$(SYN_DIR)/unit/$*,,,rtl/$*.v)

# At medium effort the layout netlist misses the clock by some 40 ps on the
# directory-to-memory-port path, which high effort closes.
synth-pnr:
	@rm -rf $(SYN_DIR)/pnr/synth/stages
	$(call synth_run,mkh_home,$(SYN_DIR)/pnr/synth,$(CFG_pnr),$(RTL_F),,high,$(abspath $(SYN_DIR)/pnr/synth/stages))

# LAYOUT
# The flow takes the netlist of synth-pnr as it stands. Its synthesis step only
# copies the file, so -o keeps make from running that step again.
# The port delays are on a virtual clock, which laypnr aligns with the built
# tree from the floorplan on. That clock has one latency at both corners, so
# an output's hold at the fast corner is judged against a tree some 200 ps
# later than its own, and detailed routing left one such port 20 ps short
# after the hold repair of global routing. The router therefore repairs
# timing once more on extracted parasitics after detailed routing. The hooks
# are written here because they hold commands of laypnr's own.
PNR_WORK = $(abspath $(SYN_DIR)/pnr/flow)
PNR_RESULTS = $(PNR_WORK)/results/asap7/mkh_home/base
PNR_ALIGN_HOOK = $(abspath $(SYN_DIR)/pnr/align_virtual_clocks.tcl)
PNR_ROUTE_HOOK = $(abspath $(SYN_DIR)/pnr/repair_routed_timing.tcl)
PNR_MAKE = $(MAKE) -C $(SYN_DIR)/pnr -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
  FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(SYN_THREADS) \
  SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/pnr/synth/mkh_home.v) \
  POST_FLOORPLAN_TCL=$(PNR_ALIGN_HOOK) POST_DETAIL_ROUTE_TCL=$(PNR_ROUTE_HOOK)

pnr: synth-pnr
	@mkdir -p $(SYN_DIR)/pnr
	@echo 'align_virtual_clocks -follow' >$(PNR_ALIGN_HOOK)
	@echo 'repair_routed_timing -hold_margin 10 -extract_args [list -ext_model_file $$::env(RCX_RULES)]' >$(PNR_ROUTE_HOOK)
	$(PNR_MAKE) synth
	$(PNR_MAKE) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish
	@$(MAKE) --no-print-directory pnr-summary

# EQUIVALENCE OF THE ROUTED NETLIST
# eqcheck refuses inputs in its working folder, so they sit one folder below.
# Synthesis drops constant and unread registers, so registers are matched by
# function from reset (mode replace) and not paired by name.
EQ_DIR = $(abspath $(SYN_DIR)/pnr/equiv)
EQ_MACROS = fakeregfile_64x64 fakeregfile_32x46
EQ_LIBS = $(foreach lib,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
  '$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(lib)')

equiv-pnr:
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	@test -f $(PNR_RESULTS)/6_final.v || { echo "FAIL equiv-pnr: no routed netlist, run make pnr"; exit 1; }
	@test -d $(SYN_DIR)/pnr/synth/stages || { echo "FAIL equiv-pnr: no synthesis stages, run make synth-pnr"; exit 1; }
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
	cp -r $(SYN_DIR)/pnr/synth/stages $(EQ_DIR)/in/stages
	$(SYNTH) ref --top mkh_home $(addprefix -G,$(CFG_pnr)) --language 1364-2005 --ignore-assertions \
	  $(addprefix --blackbox ,$(EQ_MACROS)) --findings $(EQ_DIR)/in/findings.txt \
	  -o $(EQ_DIR)/in/ref.v -f $(RTL_F) $(addprefix dv/macros/,$(addsuffix .v,$(EQ_MACROS)))
	@printf '%s\n' "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: 'mkh_home'" "verilog_design2_top: 'mkh_home'" \
	  "liberty_files: [$(subst $(space),$(comma) ,$(strip $(EQ_LIBS)))]" \
	  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk']" "hints: ['in/stages']" \
	  "report_json: 'report.json'" "log_file: 'equiv.log'" \
	  "threads: $(SYN_THREADS)" "budget_wall_s: 3600" >$(EQ_DIR)/job.yaml
	@cd $(EQ_DIR) && if $(EQUIV) --config job.yaml >run.log 2>&1; then echo "PASS equiv-pnr"; \
	else echo "FAIL equiv-pnr (log $(EQ_DIR)/run.log)"; tail -n 5 $(EQ_DIR)/run.log; exit 1; fi

# GATE-LEVEL TESTS
# The synthesized netlist runs with the kit's cell models and no timing, from
# unknown register values. top_reset_only checks that every control output is
# known from the second cycle of reset on.
GATES_CELLS = $(foreach lib,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 \
  SEQ_RVT_TT_220101 SIMPLE_RVT_TT_201020,$(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$(lib).v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATES_NETLIST ?= $(SYN_DIR)/pnr/synth/mkh_home.v
GATES_SIM = $(SIM) $(SIM_THREADS) $(SIM_CACHE) -f dv/tb/tb_gates.f $(GATES_NETLIST) $(GATES_CELLS) -nospecify \
  dv/model/mkh_ref.c $(SIM_TOP) tb_home $(addprefix $(SIM_PARAM),$(CFG_pnr)) $(SIM_SEED) 1 +seed=1

gates-pnr:
	@test -f $(GATES_NETLIST) || { echo "FAIL gates-pnr: no netlist $(GATES_NETLIST), run make synth-pnr"; exit 1; }
	$(call step,gates-pnr-flows,$(GATES_SIM) +test=top_flows)
	@grep -q '^TEST top_flows PASSED' $(BUILD)/logs/gates-pnr-flows.log || \
	  { echo "FAIL gates-pnr-flows: no pass line in $(BUILD)/logs/gates-pnr-flows.log"; exit 1; }
	$(call step,gates-pnr-amo,$(GATES_SIM) +test=top_amo_apb_gates)
	@grep -q '^TEST top_amo_apb_gates PASSED' $(BUILD)/logs/gates-pnr-amo.log || \
	  { echo "FAIL gates-pnr-amo: no pass line in $(BUILD)/logs/gates-pnr-amo.log"; exit 1; }
	$(call step,gates-pnr-stash,$(GATES_SIM) +test=top_stash_entry_kinds)
	@grep -q '^TEST top_stash_entry_kinds PASSED' $(BUILD)/logs/gates-pnr-stash.log || \
	  { echo "FAIL gates-pnr-stash: no pass line in $(BUILD)/logs/gates-pnr-stash.log"; exit 1; }
	$(call step,gates-pnr-coarse,$(GATES_SIM) +test=top_coarse_invalidate)
	@grep -q '^TEST top_coarse_invalidate PASSED' $(BUILD)/logs/gates-pnr-coarse.log || \
	  { echo "FAIL gates-pnr-coarse: no pass line in $(BUILD)/logs/gates-pnr-coarse.log"; exit 1; }

gates-pnr-reset:
	@test -f $(GATES_NETLIST) || { echo "FAIL gates-pnr-reset: no netlist $(GATES_NETLIST), run make synth-pnr"; exit 1; }
	$(call step,gates-pnr-reset,$(GATES_SIM) +test=top_reset_only)
	@grep -q '^TEST top_reset_only PASSED' $(BUILD)/logs/gates-pnr-reset.log || \
	  { echo "FAIL gates-pnr-reset: no pass line in $(BUILD)/logs/gates-pnr-reset.log"; exit 1; }
