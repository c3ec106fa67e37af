# Crocus-EC configuration for the OpenROAD flow, one unit per run

export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= cec_top

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export SDC_FILE = $(SYN_DIR)constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# SRAM macros used by the synthesis RAM wrappers
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = \
	RM_IHPSG13_1P_512x32_c2_bm_bist \
	RM_IHPSG13_1P_512x64_c2_bm_bist \
	RM_IHPSG13_2P_256x32_c2_bm_bist \
	RM_IHPSG13_2P_512x32_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
