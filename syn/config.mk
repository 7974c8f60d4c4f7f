# OpenROAD flow configuration for one unit on ASAP7 (UNIT=hfs_top, HFS_BUILD=large by default)

HFS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
HFS_BUILD ?= large
HFS_FILELIST := $(HFS_ROOT)/rtl/hfs_$(HFS_BUILD).f

UNIT ?= hfs_top

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Sources and defines
HFS_FILELIST_WORDS := $(file < $(HFS_FILELIST))

export VERILOG_FILES = $(addprefix $(HFS_ROOT)/,$(filter %.sv,$(HFS_FILELIST_WORDS))) \
  $(HFS_ROOT)/syn/asap7_fakeram_models.sv
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(HFS_FILELIST_WORDS))) \
  -D HFS_ASAP7_MACROS
export SDC_FILE = $(HFS_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 2604
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every macro the RAM wrappers can choose. The fakeram models carry one
# corner only, so they are read for both.
HFS_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(HFS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HFS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The macro placer packs RAM tiles with only their halos between them, and
# those channels hold no row. A buffer that repair_design drops inside a tile
# array must reach the edge of the array, which in hfs_sched lay beyond the
# 27 um (500 sites, 100 rows) that detailed placement searches by default. The
# limit here is in um.
export DETAIL_PLACEMENT_ARGS = -max_displacement {110 110}

# The clock tree step legalizes its buffers with the default search, so a
# wider search alone did not place hfs_sched. Its halo is widened to 3 um and
# its rows are cut 1 um from a macro instead of 2 um, which leaves a 4 um band
# of rows in every channel. At a 4 um halo the tiles and their halos would
# take three quarters of the die at 40% utilization.
ifeq ($(UNIT),hfs_sched)
export MACRO_PLACE_HALO = 3 3
export MACRO_ROWS_HALO_X = 1
export MACRO_ROWS_HALO_Y = 1
endif

# Top-level logic alone, with the units as black boxes (make synth-hfs_top)
HFS_BLACKBOX_UNITS ?=
ifneq ($(strip $(HFS_BLACKBOX_UNITS)),)
export HFS_BLACKBOX_UNITS
export SYNTH_CANONICALIZE_TCL = $(HFS_ROOT)/syn/unit_blackboxes.tcl
endif

# The reader-table write data of hfs_regs_commit runs from a flop straight to
# the macro pins. The last hold repair works on global-route parasitics and
# aims at zero slack, and the routed unit then missed by up to 15.2 ps at BC,
# where the single-corner macro model keeps its full 50 ps hold time. The
# repair of this unit therefore aims 25 ps above zero.
ifeq ($(UNIT),hfs_regs_commit)
export HOLD_SLACK_MARGIN = 25
endif
