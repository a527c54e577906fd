export PLATFORM = asap7
export DESIGN_NAME = mkh_home
export DESIGN_NICKNAME = mkh_home

# SOURCES
# The layout runs at the reduced size (32 trackers, 512 sets, 30 reads).
export VERILOG_FILES = $(sort $(wildcard $(DESIGN_DIR)/../rtl/mkh_*.v))
export VERILOG_INCLUDE_DIRS = $(DESIGN_DIR)/../rtl
export VERILOG_TOP_PARAMS = NUM_TRK 32 NUM_SETS 512 MAX_RD 30
export SDC_FILE = $(DESIGN_DIR)/mkh_home.sdc

# REGISTER-FILE MACROS
# The RAM wrapper tiles from 64x64 and 32x46 only.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

# The register files are abstract views with no layout of their own.
export GDS_ALLOW_EMPTY = fakeregfile.*

# CORNERS
# The register-file Liberty files have one corner, so both corners share them.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# Directory columns are placed in pairs around channels of rows 15 um wide,
# which the core width must hold.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macro_placement.tcl
export PLACE_DENSITY = 0.60

# RESET TIMING
# The reset port fans out to every register and is buffered only by the
# resizer after global placement, so it is left out of timing until then.
export PRE_FLOORPLAN_TCL = $(DESIGN_DIR)/reset_untimed.tcl
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timed.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(DESIGN_DIR)/reset_timed.tcl

# HOLD REPAIR
# Repair to 20 ps of hold slack. With no margin the fast corner was left one
# endpoint 5.9 ps short after routing.
export HOLD_SLACK_MARGIN = 20

# REPORTS
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/route_checks.tcl
