# the router's flow settings for the reduced build on the asap7 platform;
# DESIGN_NAME and the netlist come from syn/synth.mk
VQ_SYN_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

export PLATFORM = asap7
export DESIGN_NAME ?= vq_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(VQ_SYN_DIR)/vq_top.sdc

# register-file macros, the same Liberty at both corners
VQ_MACROS = fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(VQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(VQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, both for sign-off. The flow's CORNERS stays
# unset, because it would put both corners under one set of constraints and
# give each port clock one latency for both. The stages read CORNER's
# libraries, and from the clock tree on the layout hook adds one mode a
# corner from VQ_CORNERS, with that corner's libraries and tree latency.
export CORNER = WC
export VQ_CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan; the whole design needs room for the wiring between the units
ifeq ($(DESIGN_NAME),vq_top)
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY ?= 0.45
endif
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO ?= 2 2

# Resets are buffered only at placement, so the floorplan's timing repair
# leaves out the asynchronous pins and puts them back when it is done.
export PRE_FLOORPLAN_TCL = $(VQ_SYN_DIR)/unplaced.sdc
export POST_FLOORPLAN_TCL = $(VQ_SYN_DIR)/placed.sdc

# The macros ask for 50 ps of hold at both corners, which the fast corner
# barely meets after routing, so hold repair keeps a margin.
export HOLD_SLACK_MARGIN = 20
