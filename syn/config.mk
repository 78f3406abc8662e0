REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= vx_engine
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# SYNTH_NETLIST_FILES names the gate netlist of the synthesis step
export SDC_FILE = $(REPO_DIR)/syn/vx_tpc.sdc
export POST_FINAL_REPORT_TCL = $(REPO_DIR)/syn/layout_checks.tcl

# macros, every one that the RAM wrappers can choose
MACRO_NAMES = $(basename $(notdir $(filter rtl/common/macros/fake%,\
	$(file < $(REPO_DIR)/rtl/macros.f))))
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The flow's macro placer places the macros of every unit but the engine, the
# input formatter and the convergence controller, whose register files it left
# with pins that the router could not reach cleanly (see README.rst). These
# three take the placement script of the project and a 6 um halo.
ifneq ($(filter $(DESIGN_NAME),vx_engine vx_input_formatter vx_convergence_ctrl),)
export MACRO_PLACE_HALO = 6 6
export MACRO_PLACEMENT_TCL = $(REPO_DIR)/syn/macro_place.tcl
else
export MACRO_PLACE_HALO = 2 2
endif

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The clock gates of vx_clock_gate are the integrated cell ICGx1, which the
# platform bars, so the list is given again without ICG.
export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# floorplan and placement, with more room where macros take most of the core
# (the input formatter holds the syndrome and peeling files of 3D blocks)
ifeq ($(DESIGN_NAME),vx_product_encoder)
export CORE_UTILIZATION ?= 30
else ifeq ($(DESIGN_NAME),vx_input_formatter)
export CORE_UTILIZATION ?= 25
# At 26% the core is about 310 um high, so a column takes nine 64x64 files and
# the 48 store banks fill three columns a side. Above 27% a column takes eight,
# and the left side needs a fourth column.
else ifeq ($(DESIGN_NAME),vx_convergence_ctrl)
export CORE_UTILIZATION ?= 26
else ifeq ($(DESIGN_NAME),vx_soft_array)
export CORE_UTILIZATION ?= 40
else
export CORE_UTILIZATION ?= 45
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Pins take every track rather than every second one, because the scheduler
# and the convergence controller have more ports than the perimeter of their
# logic offers at every second track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The macro columns of the input formatter and the convergence controller
# cover their left and right core edges, so their pins go to the top and
# bottom edges.
ifneq ($(filter $(DESIGN_NAME),vx_input_formatter vx_convergence_ctrl),)
export PLACE_PINS_ARGS += -exclude left:* -exclude right:*
endif

# timing repair
# After detailed routing the clock reached three of the array's macros later
# than the estimate of global routing had it, and their pins missed hold at
# the fast corner by up to 21 ps, so hold repair keeps more in hand there.
ifeq ($(DESIGN_NAME),vx_soft_array)
export HOLD_SLACK_MARGIN = 35
else
export HOLD_SLACK_MARGIN = 10
endif
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

export NUM_CORES ?= 2

# With the engine's intake register, seeds 1 and 2 left three spacing
# violations on M4 at one pin of a soft buffer macro of the engine, and
# seed 3 routes it clean.
ifeq ($(DESIGN_NAME),vx_engine)
export OR_SEED ?= 3
else
export OR_SEED ?= 1
endif
