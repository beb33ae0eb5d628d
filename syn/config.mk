# -----------------------------------------------------------------------------
# config.mk : OpenROAD flow configuration for the reduced layout
# -----------------------------------------------------------------------------

HTD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# =============================================================================
# Design
# =============================================================================

# Two SISOs keep the neighbour links, the bank network and both macro types
# in the layout at a size that routes within a few hours.
PNR_P_MAX ?= 2
PNR_L_MAX ?= 64

export DESIGN_NAME        = htd_top
export DESIGN_NICKNAME    = htd
export PLATFORM           = ihp-sg13g2

export VERILOG_FILES      = $(addprefix $(HTD_ROOT)/,$(shell cat $(HTD_ROOT)/rtl/htd_top.f))
export SDC_FILE           = $(HTD_ROOT)/syn/htd.sdc
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES    = -DHTD_SRAM_MACROS -DHTD_P_MAX=$(PNR_P_MAX) -DHTD_L_MAX=$(PNR_L_MAX)
export SYNTH_ARGS         = -noabc

# Area mapping leaves buffering to the placer's repair, which sees the wires.
export ABC_AREA           = 1
export REMOVE_ABC_BUFFERS = 1

# =============================================================================
# SRAM macros
# =============================================================================

SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_256x48_c2_bm_bist RM_IHPSG13_2P_256x8_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS      = $(ADDITIONAL_TYP_LIBS)

# =============================================================================
# Floorplan and timing
# =============================================================================

export CORNERS           = slow fast
export DIE_AREA           = 0 0 2000 2000
export CORE_AREA          = 20 20 1980 1980
export PDN_TCL           = $(HTD_ROOT)/syn/pdn.tcl
export MACRO_PLACE_HALO  = 20 20
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.1
export POST_FINAL_REPORT_TCL = $(HTD_ROOT)/syn/pnr_corners.tcl
