# ============================================================================
# config.mk : layout settings of one unit on ASAP7
# ============================================================================
# UNIT names the top module and UNIT_NETLIST its synthesized netlist. SIZE
# names the parameter set, so that each size keeps its own results.

UNIT          ?= vl_reg
SIZE          ?= default
UNIT_NETLIST  ?= $(WORK_HOME)/$(UNIT)_$(SIZE).v
SYN_DIR       := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = villarrica
export FLOW_VARIANT        = $(UNIT)_$(SIZE)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE            = $(SYN_DIR)vl_unit.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# The macros have a typical-corner model only, which stands in at both
# corners.
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    ?= 45

# At 45 % the macro placer set two pulse store macros of vl_cpg 2.1 um apart,
# and the router left 380 spacing violations on M4 at their pins. At 40 % the
# unit routes clean.
ifeq ($(UNIT),vl_cpg)
export CORE_UTILIZATION    = 40
endif
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       ?= 0.60

# The register file and the wide units have more ports than a core of their
# logic has edge, so pins take every track.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# Recovery and removal checks are off until global placement has built the
# reset trees, because the floorplan's repairs and the timing-driven
# placement would otherwise be steered by reset nets on a single driver.
# They are on in every stage from the repair after global placement to the
# final report. The floorplan's setting is written into its SDC and read
# back by every later stage, so each of them turns the checks on again once
# it has read its SDC.
export PRE_FLOORPLAN_TCL   = $(SYN_DIR)pre_place.tcl

RESET_CHECKS_TCL                        = $(SYN_DIR)reset_checks.tcl
export PRE_RESIZE_TCL                   = $(RESET_CHECKS_TCL)
export PRE_DETAIL_PLACE_TCL             = $(RESET_CHECKS_TCL)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(RESET_CHECKS_TCL)
export PRE_CTS_TCL                      = $(RESET_CHECKS_TCL)
export PRE_GLOBAL_ROUTE_TCL             = $(RESET_CHECKS_TCL)
export PRE_DETAIL_ROUTE_TCL             = $(RESET_CHECKS_TCL)
export PRE_FILLCELL_TCL                 = $(RESET_CHECKS_TCL)
export PRE_DENSITY_FILL_TCL             = $(RESET_CHECKS_TCL)
export PRE_FINAL_REPORT_TCL             = $(RESET_CHECKS_TCL)

# ----------------------------------------------------------------------------
# Repair and routing
# ----------------------------------------------------------------------------
export TNS_END_PERCENT     = 100

# Hold is repaired on estimated wires, and the extracted wires of the final
# report can take a few ps back, so repairs aim 15 ps above zero.
export HOLD_SLACK_MARGIN   = 15
export POST_CTS_TCL        = $(SYN_DIR)hold_repair.tcl
export SKIP_LAST_GASP      = 0
export ROUTING_LAYER_ADJUSTMENT = 0.45

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl
