# one config for every unit. The caller sets DESIGN_NAME, SDC_FILE (the
# constraints of the unit's block) and UNIT_DIR, whose synth folder holds the
# unit's netlist.
SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM = asap7
export DESIGN_NAME ?= sk_csr
export SYNTH_NETLIST_FILES = $(UNIT_DIR)/synth/$(DESIGN_NAME).v
export SDC_FILE ?= $(SYN_DIR)/sk_iommu.sdc

# macros, the list that synthesis reads
MACRO_NAMES := $(basename $(notdir $(filter %.v %.sv,$(shell cat $(SYN_DIR)/macros.f))))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY_LB_ADDON ?= 0.10

# the arbiter has over 1,700 port bits, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair aims 20 ps past zero on hold, because extraction after routing takes
# a few ps off it, most at the macros' data pins
export SETUP_SLACK_MARGIN ?= 0
export HOLD_SLACK_MARGIN ?= 20

# hooks
export POST_FLOORPLAN_TCL = $(SYN_DIR)/pnr/time_reset.tcl
export POST_CTS_TCL = $(SYN_DIR)/pnr/repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr/report_corners.tcl
