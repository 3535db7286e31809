# Layout of Meadowlands-L1D on ASAP7

CONFIG_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(CONFIG_DIR)/..)

export DESIGN_NAME     = mdl_l1d
export DESIGN_NICKNAME = mdl_l1d
export PLATFORM        = asap7

# Layout starts from the synthesized netlist (SYNTH_NETLIST_FILES); the
# sources are listed with the packages first for the flow's own reads
RTL_FILES                    = $(sort $(wildcard $(PROJECT_DIR)/rtl/*.sv))
RTL_PACKAGES                 = $(filter %_pkg.sv,$(RTL_FILES))
export VERILOG_FILES         = $(PROJECT_DIR)/rtl/mdl_pkg.sv \
  $(filter-out $(PROJECT_DIR)/rtl/mdl_pkg.sv,$(RTL_PACKAGES)) \
  $(filter-out $(RTL_PACKAGES),$(RTL_FILES))
export VERILOG_INCLUDE_DIRS  = $(PROJECT_DIR)/rtl
export SDC_FILE              = $(CONFIG_DIR)/constraints.sdc

# SRAM macros behind the RAM wrapper, one model each in rtl/macros
RAM_MACROS             = $(basename $(notdir $(wildcard $(PROJECT_DIR)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# Macros in spines with their pins facing out (macro_placement.tcl). Rows
# stop 16 um short of a macro's side, which leaves a routing channel in
# front of every pin edge. The prefetcher's register files have their pins
# 0.144 um apart on M4, and with 8 um most of the router's violations lay at
# their pin edges. The halo is one value for every macro, and a placement
# blockage beside a macro would cover the end caps of the cut rows.
export MACRO_PLACEMENT_TCL = $(CONFIG_DIR)/macro_placement.tcl
export MACRO_ROWS_HALO_X   = 16
export MACRO_ROWS_HALO_Y   = 2

# The units stay modules of their own, so that the routed netlist can be
# proved unit by unit
export OPENROAD_HIERARCHICAL = 1

# The reset is timed once placement has buffered it
export PRE_CTS_TCL = $(CONFIG_DIR)/reset_timing.tcl

# Slack of each corner for the layout checks
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)/corner_slack.tcl
