SYN_DIR ?= $(BUILD)/syn
SYN_SDC := syn/mkh_home.sdc
SYN_THREADS ?= 4
UNIT ?= mkh_mesh_port
FLOW_HOME ?= /opt/orfs/flow

# SYNTHESIS RUN
# $(1) top, $(2) output folder, $(3) top parameters, $(4) file list, $(5) sources
define synth_run
	@mkdir -p $(2)
	@if SYNTH_TOP=$(1) SYNTH_OUT=$(2) SYNTH_PARAMS="$(3)" SYNTH_FILE_LIST="$(4)" \
	    SYNTH_SOURCES="$(5)" SYNTH_SDC=$(SYN_SDC) SYNTH_THREADS=$(SYN_THREADS) \
	    SYNTH_RTL_DIR=rtl PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	    $(SYNTH) tools/synth.tcl >$(2)/synth.log 2>&1; then :; \
	else echo "FAIL synth $(1) (log $(2)/synth.log)"; tail -n 20 $(2)/synth.log; exit 1; fi
	@cat $(2)/summary.txt
	@if grep -q '^timing met' $(2)/summary.txt; then echo "PASS synth $(1)"; \
	else echo "FAIL synth $(1): setup missed, paths in $(2)/paths.txt"; exit 1; fi
endef

.PHONY: synth synth-unit synth-pnr pnr

synth:
	$(call synth_run,mkh_home,$(SYN_DIR)/mkh_home,,$(RTL_F),)

synth-unit: $(addprefix synth-unit-,$(UNIT))

synth-unit-%:
	$(call synth_run,$*,$(SYN_DIR)/unit/$*,,,rtl/$*.v)

synth-pnr:
	$(call synth_run,mkh_home,$(SYN_DIR)/pnr/synth,$(CFG_pnr),$(RTL_F),)

# LAYOUT
# The flow takes the netlist of synth-pnr as it stands. Its synthesis step only
# copies the file, so -o keeps make from running that step again.
# The port delays are on a virtual clock, which laypnr aligns with the built
# tree from the floorplan on. The hook is written here because it holds a
# command of laypnr's own.
PNR_WORK = $(abspath $(SYN_DIR)/pnr/flow)
PNR_RESULTS = $(PNR_WORK)/results/asap7/mkh_home/base
PNR_ALIGN_HOOK = $(abspath $(SYN_DIR)/pnr/align_virtual_clocks.tcl)
PNR_MAKE = $(MAKE) -C $(SYN_DIR)/pnr -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
  FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(SYN_THREADS) \
  SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/pnr/synth/mkh_home.v) \
  POST_FLOORPLAN_TCL=$(PNR_ALIGN_HOOK)

pnr: synth-pnr
	@mkdir -p $(SYN_DIR)/pnr
	@echo 'align_virtual_clocks -follow' >$(PNR_ALIGN_HOOK)
	$(PNR_MAKE) synth
	$(PNR_MAKE) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish
