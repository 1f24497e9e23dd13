# Layout of the 32-branch build (rtl/pnr.f) on IHP SG13G2

PNR_SETUP := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_ROOT := $(abspath $(PNR_SETUP)/../..)

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = mrj_top
export DESIGN_NICKNAME = mrj_pnr

# The synthesized netlist and the product constraints
export SYNTH_NETLIST_FILES ?= $(PNR_ROOT)/build/pnr/synth/netlist.v
export SDC_FILE = $(PNR_ROOT)/syn/mrj.sdc

# SRAM macros, as instantiated in the netlist
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -o '^ *RM_IHPSG13_[0-9A-Za-z_]*' $(SYNTH_NETLIST_FILES) 2> /dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
# The kit gives the macros' fast corner at -55 C, the cells' at -40 C
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)

export CORNERS = slow fast

# Floorplan
export DIE_AREA = 0 0 2800 2800
export CORE_AREA = 20 20 2780 2780
export MACRO_PLACE_HALO = 30 30
export MACRO_PLACEMENT_TCL = $(PNR_SETUP)/macro_place.tcl
export PDN_TCL = $(PNR_SETUP)/pdn.tcl
export TAPCELL_TCL = $(PNR_SETUP)/tapcell.tcl

# Placement and repair
export PLACE_DENSITY = 0.70
export HOLD_SLACK_MARGIN = 0.2
export NUM_CORES ?= $(shell nproc)

# Release figures
export POST_FINAL_REPORT_TCL = $(PNR_SETUP)/signoff.tcl
