# =============================================================================
# config.mk : layout settings for every block on ASAP7
# =============================================================================
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# =============================================================================
# Design
# =============================================================================
export PLATFORM        = asap7
export DESIGN_NAME    ?= pkd_rx
export PKD_LANES      ?= 4
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(PKD_LANES)

export VERILOG_FILES        = $(addprefix $(RTL_DIR)/,$(filter %.v,$(shell cat $(RTL_DIR)/pkd_rx.f)))
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export VERILOG_DEFINES      = -D PKD_RAM_MACROS
export SDC_FILE             = $(SYN_DIR)/constraints.sdc

# Resets are timed from the first layout step on, once repair can buffer them
export PKD_TIME_RESETS      = 1

# =============================================================================
# Corners and libraries
# =============================================================================
export CORNER          = WC
export CORNERS         = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# =============================================================================
# Timing repair and sign-off
# =============================================================================
# Hold is repaired to 10 ps over zero, because extraction after routing can
# take a few ps from the fast corner.
export HOLD_SLACK_MARGIN     = 10
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
