# ============================================================================
# config.mk : Layout settings on ASAP7
# ============================================================================

AW_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
AW_VARIANT ?= aw_attn_b16

# ---- Design ----
export DESIGN_NAME          = $(AW_VARIANT)
export DESIGN_NICKNAME      = $(AW_VARIANT)
export PLATFORM             = asap7
export VERILOG_FILES        = $(addprefix $(AW_ROOT)/, \
    $(shell grep -v -e '^+' -e '^//' -e '^$$' -e 'rtl/lib/macros/' $(AW_ROOT)/rtl/$(AW_VARIANT).f))
export VERILOG_INCLUDE_DIRS = $(AW_ROOT)/rtl/include
export SDC_FILE             = $(AW_ROOT)/syn/aw_attn.sdc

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
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
