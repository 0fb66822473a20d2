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

# The flow reads the slow corner's libraries alone, and every step that times the design then gives each
# corner of PNR_CORNERS a timing mode of its own (corner_modes.tcl), so that the port clock follows that
# corner's tree. The macro Liberty has one corner, so it joins both.
export CORNER = WC
export CORNERS =
export PNR_CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The tag table and the divergence unit are routed by the flow's own router, which lands vias on macro
# pins that an M5 track crosses. Their macros are moved after placement so that their pins lie midway
# between M5 tracks.
ifneq ($(filter ksc_mem_table ksc_divergence,$(DESIGN_NAME)),)
  export POST_MACRO_PLACE_TCL = $(SYN_CONFIG_DIR)macro_pin_tracks.tcl
endif

# Pins go on two layers of each edge, so that units with thousands of port bits fit a small die
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Die size from the synthesized cell area and the port bits. The core is a square at 40 % utilization,
# and the die grows where its edges cannot hold every pin at 0.08 um each. Four pin places per 0.22 um
# of edge exist on two layers at two tracks apart, so 0.08 um leaves a third of them free for the corners
# and for access.
PNR_UTILIZATION ?= 40
# The load-data buffer's 17 macros are three quarters of its cell area, and the hold buffers in front of
# their pins need room in the rows beside them. At 35 % global routing failed on congestion near the
# macros after 2,702 hold buffers.
ifeq ($(DESIGN_NAME),ksc_mem_ldbuf)
  PNR_UTILIZATION := 30
  # With a 20 ps margin its hold slack at the fast corner fell below zero after detailed routing, so its
  # hold repair aims at 40 ps
  HOLD_SLACK_MARGIN ?= 40
endif
# The completion merge is little more than paths from port to port, and the hold buffers on them at the
# fast corner triple its cells, which filled the rows of a die at 40 %
ifeq ($(DESIGN_NAME),ksc_done_merge)
  PNR_UTILIZATION := 10
endif
# At 40 % the divergence unit kept two end-of-line violations on M5 beside its stack macros
ifeq ($(DESIGN_NAME),ksc_divergence)
  PNR_UTILIZATION := 35
endif
PNR_MARGIN ?= 2
PNR_PIN_EDGE ?= 0.08
PNR_SUMMARY = $(dir $(SYNTH_NETLIST_FILES))summary.txt
PNR_CELL_AREA := $(shell awk '$$1 == "area_um2" {print $$2}' $(PNR_SUMMARY) 2>/dev/null)
PNR_PORT_BITS := $(shell awk -v top=$(DESIGN_NAME) -f $(SYN_CONFIG_DIR)port_bits.awk $(SYNTH_NETLIST_FILES) 2>/dev/null)
ifeq ($(PNR_CELL_AREA)$(PNR_PORT_BITS),)
  $(error layout: no cell area in $(PNR_SUMMARY) or no ports in $(SYNTH_NETLIST_FILES))
endif
PNR_DIE_SIDE := $(shell awk -v area=$(PNR_CELL_AREA) -v bits=$(PNR_PORT_BITS) -v util=$(PNR_UTILIZATION) \
  -v margin=$(PNR_MARGIN) -v pin=$(PNR_PIN_EDGE) 'BEGIN { \
    side = sqrt(area * 100 / util) + 2 * margin; \
    if (bits * pin / 4 > side) side = bits * pin / 4; \
    printf "%.3f", int(side / 0.27 + 1) * 0.27 }')
export DIE_AREA = 0 0 $(PNR_DIE_SIDE) $(PNR_DIE_SIDE)
export CORE_AREA = $(PNR_MARGIN) $(PNR_MARGIN) \
  $(shell awk -v side=$(PNR_DIE_SIDE) -v margin=$(PNR_MARGIN) 'BEGIN { printf "%.3f %.3f", side - margin, side - margin }')

# Hold is repaired at the fast corner with some margin, and once more after the clock tree with a larger
# buffer budget (repair_hold.tcl)
export HOLD_SLACK_MARGIN ?= 20
export PNR_HOLD_BUFFER_PERCENT ?= 50
export POST_CTS_TCL = $(SYN_CONFIG_DIR)repair_hold.tcl
