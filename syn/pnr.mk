# Crocus-EC layout settings, on top of the synthesis configuration

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export PDN_TCL = $(SYN_DIR)pnr_pdn.tcl
export NUM_CORES ?= 3

# Floorplan
# The platform power ring sits in the core margin and needs at least 20 um.
export CORE_MARGIN = 20
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(SYN_DIR)pnr_macros.tcl

# Standard cells may sit up to 10 um from a macro, so that tie cells and
# buffers land in the channel beside the pins they serve.
export MACRO_BLOCKAGE_HALO = 10
export PLACE_DENSITY = 0.60

export PRE_CTS_TCL = $(SYN_DIR)pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)pnr_repair.tcl

# Decap cells break the M1.b spacing rule next to each other, so only fill cells are used.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Die sizes, in um
# Units without macros are sized from their cell area. Macro units get a fixed
# die with two stacks of macros, each macro above a channel (100 um unless
# the unit gives another), and the logic between the stacks. The coefficient
# store's 16 banks send two 192-bit rows to the middle, and the logic of the
# history store and the AFE interface filled most of a middle of about 450 um,
# so these three get wider middles.
UNIT_DIE_cec_fb_state = 1760 1340
UNIT_DIE_cec_coef_store = 1800 2860
UNIT_CHANNEL_cec_coef_store = 140
UNIT_DIE_cec_afe_if = 2600 960
UNIT_DIE_cec_hist_store = 2600 960
UNIT_DIE_cec_loops = 1900 960
UNIT_DIE_cec_mon_state = 1900 960
# Control's active configuration (8 macros) and shadow configuration (7 macros)
UNIT_DIE_cec_ctrl_admit_active = 1600 1140
UNIT_DIE_cec_ctrl_apb = 1760 1100

ifneq ($(UNIT_DIE_$(DESIGN_NAME)),)
  DIE_WIDTH := $(word 1,$(UNIT_DIE_$(DESIGN_NAME)))
  DIE_HEIGHT := $(word 2,$(UNIT_DIE_$(DESIGN_NAME)))
  export DIE_AREA = 0 0 $(DIE_WIDTH) $(DIE_HEIGHT)
  export CORE_AREA = 20 20 $(shell echo $$(($(DIE_WIDTH) - 20))) $(shell echo $$(($(DIE_HEIGHT) - 20)))
  # The congestion estimate of global placement sees the macro pin rows as
  # overflow, and in the coefficient store it inflated the cells again and
  # again for over 2,000 iterations, so placement is not routability driven here.
  export GPL_ROUTABILITY_DRIVEN = 0
  export MACRO_CHANNEL = $(or $(UNIT_CHANNEL_$(DESIGN_NAME)),100)
else
  export CORE_UTILIZATION = 40
endif
