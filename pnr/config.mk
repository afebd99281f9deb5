# Layout build of the block at 256 bunch slots, for the OpenROAD flow scripts. The netlist comes from
# the synthesis of rtl/ulm_pnr.f, and the constraints are the ones synthesis uses.
ULM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7
export DESIGN_NAME = ulm_top
export DESIGN_NICKNAME = ulm

export SYNTH_NETLIST_FILES = $(ULM_NETLIST)
export SDC_FILE            = $(ULM_ROOT)/syn/ulm.sdc

# MACROS
ULM_MACROS = fakeram_256x128 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(ULM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ULM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The synchronous reset reaches every register unbuffered until the resizer builds its tree after global
# placement, so the floorplan's timing repair looks at data paths only.
export PRE_FLOORPLAN_TCL  = $(ULM_ROOT)/pnr/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(ULM_ROOT)/pnr/reset_timed.tcl
