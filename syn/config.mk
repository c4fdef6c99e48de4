# Layout of one unit in the layout configuration on ASAP7. DESIGN_NAME,
# DESIGN_NICKNAME (the unit) and the synthesized netlist come from the Makefile.

export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# RAM macros
CBG_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
	fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(CBG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CBG_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Every macro keeps 5 um free of cells, to leave the wires to its M4 pins some
# room beside the supply straps
export MACRO_PLACE_HALO = 5 5

# Corners. The macros have one Liberty view, so both corners share it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Units with 40 or more macros get a larger core, so that the wires to the
# macro pins find tracks between the macros
ifneq ($(filter $(DESIGN_NICKNAME),cq_post lz4 meta_cache prp_dma sq_fetch),)
export CORE_UTILIZATION = 35
endif

# Pins on every track, because the units' configuration and table ports run
# to several thousand bits on small dies
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair every failing end, not only the worst ones
export TNS_END_PERCENT = 100

# The macro placer puts register-file pins on the M4 tracks in y but not in x.
# Where an M3 or M5 track crosses a pin, the router drops its via onto the pin
# and the minimum-area patch breaks the spacing rules. The units built on
# fakeregfile_128x64 therefore move their register files sideways right after
# macro placement, before the supply grid is built, so that no such track
# crosses a pin.
ifneq ($(filter $(DESIGN_NICKNAME),cq_post lz4 prp_dma sq_fetch),)
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_pin_tracks.tcl
endif

# Cells, area, slack per corner and unrouted nets for the summary
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_report.tcl
