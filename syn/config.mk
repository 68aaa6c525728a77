# ============================================================================
# config.mk : Layout settings for one unit on ASAP7
# ============================================================================

AW_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
AW_UNIT    ?= aw_csr
AW_NETLIST ?=

# ---- Design ----
# The netlist comes from the unit synthesis of make pnr. The sources are
# listed for the flow's own checks only.
export DESIGN_NAME          = $(AW_UNIT)
export DESIGN_NICKNAME      = $(AW_UNIT)
export PLATFORM             = asap7
export VERILOG_FILES        = $(sort $(wildcard $(AW_ROOT)/rtl/lib/*.v $(AW_ROOT)/rtl/units/*.v))
export VERILOG_INCLUDE_DIRS = $(AW_ROOT)/rtl/include
export SYNTH_NETLIST_FILES  = $(AW_NETLIST)
export SDC_FILE             = $(AW_ROOT)/syn/aw_unit.sdc

# ---- Corners ----
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- Macros ----
# The fakeram macros have one timing view, used at both corners
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ---- Floorplan and placement ----
# Modules with many ports for their size get a lower utilization and wider
# pin spacing through PNR_FLOW_VARS of make pnr, because pins on every
# second track crowd the routing at the die edge.
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60

# ---- Timing repair ----
# Every endpoint is repaired, not only the worst share of them. Hold is
# repaired to 10 ps before routing, because the detailed router changes
# the wires after the last repair and can take a few ps of hold slack.
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10

# ---- Hooks ----
export POST_CTS_TCL          = $(AW_ROOT)/syn/repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(AW_ROOT)/syn/layout_report.tcl
