SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= kz_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# The gate netlist of our own synthesis run is handed in as SYNTH_NETLIST_FILES
# and the flow's synthesis step is skipped by the caller.
export SDC_FILE = $(SYN_DIR)/kz_top.sdc

# ==============================================================================
# CORNERS
# ==============================================================================
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# ==============================================================================
# SRAM MACROS
# ==============================================================================
# Only the macros that the netlist instantiates are read.
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_CELLS := $(sort $(shell grep -oh 'RM_IHPSG13_[A-Za-z0-9_]*' $(SYNTH_NETLIST_FILES) 2>/dev/null))

export ADDITIONAL_LEFS = $(SRAM_CELLS:%=$(SRAM_DIR)/lef/%.lef)
export ADDITIONAL_GDS = $(SRAM_CELLS:%=$(SRAM_DIR)/gds/%.gds)
export ADDITIONAL_SLOW_LIBS = $(SRAM_CELLS:%=$(SRAM_DIR)/lib/%_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(SRAM_CELLS:%=$(SRAM_DIR)/lib/%_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(SRAM_CELLS:%=$(SRAM_DIR)/lib/%_fast_1p32V_m55C.lib)

# ==============================================================================
# FLOORPLAN
# ==============================================================================
export CORE_UTILIZATION ?= 55
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(SYN_DIR)/pdn.tcl
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/floorplan_pre.tcl

# ==============================================================================
# PLACE AND ROUTE
# ==============================================================================
export TNS_END_PERCENT = 100
export POST_CTS_TCL = $(SYN_DIR)/cts_post.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_post.tcl

# Decap cells break rule M1.b of the kit's DRC deck, so rows are filled with
# plain fill cells only.
export USE_FILL = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
