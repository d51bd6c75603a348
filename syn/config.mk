GCR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM    = asap7
export DESIGN_NAME = gcr_top

# layout point: two cores, 512 L2 entries, every other parameter at its minimum
export VERILOG_FILES        = $(sort $(wildcard $(GCR_ROOT)/rtl/*.v))
export VERILOG_INCLUDE_DIRS = $(GCR_ROOT)/rtl/include
export VERILOG_TOP_PARAMS   = NCORES 2 L1_ENTRIES 8 L2_ENTRIES 512 L2_WAYS 4 NWALKERS 2 NDOMAINS 2 SP_ENTRIES 16 PWC_ENTRIES 8
export SDC_FILE             = $(GCR_ROOT)/syn/constraints/gcr_top.sdc

# RAM macros, one for each simulation model
GCR_MACROS = $(basename $(notdir $(wildcard $(GCR_ROOT)/rtl/macros/*.v)))
export ADDITIONAL_LEFS = $(foreach macro,$(GCR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GCR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# the walker allocator has more pins than every second track of its die's edge holds, so
# they take every track rather than growing the die and its port wires
ifeq ($(DESIGN_NAME),gcr_walloc)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# sign-off figures of each corner, read by the layout report
export POST_FINAL_REPORT_TCL = $(GCR_ROOT)/syn/signoff.tcl
