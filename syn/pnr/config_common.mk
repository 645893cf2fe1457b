# Layout settings shared by both builds, included from each build's config

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(PNR_DIR)/../..)

export PLATFORM = ihp-sg13g2
export DESIGN_NICKNAME = $(DESIGN_NAME)

# The netlist comes from the project's own synthesis; the caller names it.
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/pnr/$(BUILD)/synth/$(DESIGN_NAME).v
export SDC_FILE = $(PROJECT_DIR)/syn/gb_ttc.sdc

# SRAM macros
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# floorplan
# The macros are placed by the flow's macro placer. Their signal pins sit on
# the bottom edge, so the halo leaves room for the pin escape.
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PNR_DIR)/pdn.tcl
export PLACE_DENSITY = 0.62

# figures for check_reports.py
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff_report.tcl
