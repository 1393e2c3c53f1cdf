# ============================================================================
# config.mk : layout settings for the ASAP7 platform
# ============================================================================

HSD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
export PLATFORM        = asap7
export DESIGN_NAME     ?= hsd_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES   = $(addprefix $(HSD_ROOT)/, \
                           $(shell grep -v '^//' $(HSD_ROOT)/rtl/hsd.f))
export SDC_FILE        = $(HSD_ROOT)/syn/hsd_top.sdc

# Corners: slow for setup, fast for hold
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros, one-port fakeram7 and 1R1W fakeregfile
RAM_MACROS             ?= fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 \
                          fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS += $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS += $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
HALO_hsd_msg_rx         = 6 6
HALO_hsd_msg_srx        = 6 6
HALO_hsd_axi_sub_rd     = 6 6
HALO_hsd_axi_mgr        = 6 6
HALO_hsd_rx             = 6 6
export MACRO_PLACE_HALO = $(or $(HALO_$(DESIGN_NAME)),2 2)

# Parts with fakeregfile_128x64 macros place them by script, with each pin
# edge between two M5 tracks. Left to the macro placer, most pins of some
# columns ended as spacing faults against the macro power pins.
PLACEMENT_hsd_axi_sub_rd = $(HSD_ROOT)/syn/macro_columns.tcl
PLACEMENT_hsd_axi_mgr    = $(HSD_ROOT)/syn/macro_columns.tcl
PLACEMENT_hsd_msg_rx     = $(HSD_ROOT)/syn/macro_columns.tcl
PLACEMENT_hsd_msg_srx    = $(HSD_ROOT)/syn/macro_columns.tcl
PLACEMENT_hsd_rx         = $(HSD_ROOT)/syn/macro_columns.tcl
export MACRO_PLACEMENT_TCL = $(PLACEMENT_$(DESIGN_NAME))
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement. Units with some 3,000 pins, and parts with many
# pins beside eight or more RAM macros, get a larger die than their cells
# need, so that every pin has a place on the edge and room to be routed.
# The macros of those parts also keep wider channels between them.
UTILIZATION_hsd_lane_map  = 15
UTILIZATION_hsd_tx        = 25
UTILIZATION_hsd_rx        = 25
UTILIZATION_hsd_msg_rx    = 15
UTILIZATION_hsd_msg_srx   = 15
UTILIZATION_hsd_axi_sub_rd = 25
UTILIZATION_hsd_axi_mgr   = 25
UTILIZATION_hsd_dll_ctl_move = 12
export CORE_UTILIZATION  ?= $(or $(UTILIZATION_$(DESIGN_NAME)),40)
export CORE_ASPECT_RATIO  = 1
export PLACE_DENSITY     ?= 0.55

# Parts with RAM macros beside many pins keep 10 um between the core and
# the die edge. The macro placer put the macros against the core edge, and
# with less room the router left shorts and spacing faults between the pin
# wires and the power pins of the macros.
MARGIN_hsd_msg_rx         = 10
MARGIN_hsd_msg_srx        = 10
MARGIN_hsd_axi_sub_rd     = 10
MARGIN_hsd_axi_mgr        = 10
MARGIN_hsd_rx             = 10
export CORE_MARGIN        = $(or $(MARGIN_$(DESIGN_NAME)),2)

# Hold repair keeps 10 ps in hand at every corner
export HOLD_SLACK_MARGIN  = 10
export POST_CTS_TCL       = $(HSD_ROOT)/syn/hold_repair.tcl

# Sign-off figures per corner, ports and unrouted nets
export POST_FINAL_REPORT_TCL = $(HSD_ROOT)/syn/signoff.tcl
