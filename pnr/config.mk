# SG13G2 layout of one netlist: dln_top or one unit, with the SRAM macros it holds
export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= dln_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export SDC_FILE = $(PNR_DIR)dln_top.sdc
export PDN_TCL = $(PNR_DIR)pdn.tcl
export PRE_FLOORPLAN_TCL = $(PNR_DIR)floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(PNR_DIR)floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)final_post.tcl

# MACROS
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_CELLS := $(shell grep -ho '^ *RM_IHPSG13_[A-Za-z0-9_]*' $(SYNTH_NETLIST_FILES) | sort -u)
export ADDITIONAL_LEFS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lef/$(cell).lef)
export ADDITIONAL_GDS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/gds/$(cell).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach cell,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(cell)_typ_1p20V_25C.lib)
export MACRO_PLACE_HALO = 20 20

# CORNERS
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 55
export PLACE_DENSITY ?= 0.60

# Decap cells are left out of the fill because they break rule M1.b.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

export NUM_CORES ?= 4
