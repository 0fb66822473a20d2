# Layout settings for OpenROAD-flow-scripts on asap7

SYN_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_CONFIG_DIR)/..)

export DESIGN_NAME ?= ksc_core
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

# Netlist from synthesis, never the RTL, so the macro stays the library cell
export SYNTH_NETLIST_FILES ?= $(REPO_DIR)/build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v
export SDC_FILE ?= $(SYN_CONFIG_DIR)ksc_core.sdc

# Register-file macros
LAYOUT_MACROS ?= fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for repair, both corners for reports. The macro Liberty has one corner, so it joins both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Hold is repaired at the fast corner with some margin
export HOLD_SLACK_MARGIN ?= 20
