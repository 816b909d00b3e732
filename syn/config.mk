# ============================================================================
# config.mk : layout settings of every block on ASAP7
# ============================================================================

FW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ============================================================================
# Design
# ============================================================================

export PLATFORM         = asap7
# The sequencer by default, the other blocks with their top, file list and SDC
FW_TOP                 ?= fw_rcs_top
FW_FILE_LIST           ?= rtl/rcs.f
FW_SDC                 ?= syn/constraints.sdc

export DESIGN_NAME      = $(FW_TOP)
export DESIGN_NICKNAME  = flatworm_rcs

export VERILOG_FILES    = $(addprefix $(FW_ROOT)/,$(shell grep -v -e '^[[:space:]]*$$' \
                            -e '^[[:space:]]*//' $(FW_ROOT)/$(FW_FILE_LIST)))
export VERILOG_DEFINES  = -D FW_ASIC_CELLS
export SDC_FILE         = $(FW_ROOT)/$(FW_SDC)

# ============================================================================
# Macros
# ============================================================================

# The sequencer and the engine use the RAM macro, the interference block the
# register file
FW_MACRO               ?= fakeram7_256x32
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/$(FW_MACRO).lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/$(FW_MACRO).lib
export MACRO_PLACE_HALO = 2 2

# The RAM macros have abstract views only
export GDS_ALLOW_EMPTY  = fake.*

# The register file is moved after placement so that no M5 track crosses its pins
ifeq ($(FW_MACRO),fakeregfile_128x64)
export POST_MACRO_PLACE_TCL = $(FW_ROOT)/syn/macro_tracks.tcl
endif

# ============================================================================
# Corners
# ============================================================================

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# ============================================================================
# Hooks
# ============================================================================

export PRE_CTS_TCL           = $(FW_ROOT)/syn/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(FW_ROOT)/syn/signoff.tcl
