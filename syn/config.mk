# Schooner-CHE unit layout, ASAP7

# Unit and netlist come from the make command line
export PLATFORM = asap7
export DESIGN_NAME ?= sch_hash
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(SCH_ROOT)/build/synth/$(DESIGN_NAME)/netlist.v
export SDC_FILE = $(SCH_ROOT)/syn/sch.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros that the RAM wrapper can pick
# fakeregfile_128x64 is left out. Its power straps start 24 nm from its
# signal pins, inside the gap that its M4 obstruction leaves for reaching
# them, and the router left hundreds of M4 violations at those pins. The
# wrapper builds those arrays from fakeregfile_64x64 instead.
SCH_MACROS = \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(SCH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SCH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.15
# The register files have all their pins on M4 along one long edge. A 5 um
# halo leaves 10 um between two of them placed pins to pins, where the 2 um
# halo left the router of sch_cmp a 5 um channel. The 2 um halo was only tried
# with fakeregfile_128x64, whose pins the router could not reach anyway.
export MACRO_PLACE_HALO = 5 5

# The 136 macros of sch_bfs take most of its core. At 45%, with 112 macros
# of which 24 were fakeregfile_128x64, the router left 1,365 violations.
ifeq ($(DESIGN_NAME),sch_bfs)
export CORE_UTILIZATION = 30
endif

# sch_mem has 6,801 pins, more than every second track of its edge holds.
# Its hold repair stopped at zero slack by the estimate, and after routing 21
# of its feedback paths missed hold at BC by up to 0.8 ps, so the repair aims
# at 10 ps. The margin covers that drop from the estimate to the routed slack,
# not the clock uncertainty, so it stays with the lower hold uncertainty.
ifeq ($(DESIGN_NAME),sch_mem)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export HOLD_SLACK_MARGIN = 10
endif

# At its reduced size, sch_fau missed hold at BC by up to 11.7 ps after
# routing with the repair aimed at zero, mostly at the fill data registers
# behind the read data port of sch_mem, so the repair aims at 25 ps. That
# margin ran the repair out of buffers while hold checks carried the 50 ps
# setup uncertainty, because most endpoints then fell inside it. At 20 ps of
# hold uncertainty far fewer do, and the margin is kept.
# The ports of the second maintenance range took sch_fau to 10,922 pins, past
# the 10,900 places of every second track, so its pins take every track as
# those of sch_mem do.
ifeq ($(DESIGN_NAME),sch_fau)
export HOLD_SLACK_MARGIN = 25
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Per-corner slack, failing paths and routing counts for the summary
export POST_FINAL_REPORT_TCL = $(SCH_ROOT)/syn/pnr_report.tcl
