# ORFS design configuration

export PLATFORM = asap7

# Select the block
BLOCK ?= mrs_fft
export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

# Keep the work files in the ignored build folder
export WORK_HOME ?= $(REPO_ROOT)/build/syn
export FLOW_VARIANT ?= base

# Build the sources from the file lists, package first
ifeq ($(BLOCK),mrs_top)
BLOCK_LISTS ?= rtl/mrs_common.f rtl/mrs_fft.f rtl/mrs_reorder.f rtl/mrs_ingest.f rtl/mrs_host.f \
  rtl/mrs_cube_writer.f rtl/mrs_sequencer.f rtl/mrs_doppler_reader.f rtl/mrs_nci.f rtl/mrs_cfar.f \
  rtl/mrs_peak.f rtl/mrs_angle.f rtl/mrs_top.f
else ifeq ($(BLOCK),mrs_angle)
BLOCK_LISTS ?= rtl/mrs_common.f rtl/mrs_fft.f rtl/mrs_angle.f
else ifneq ($(filter mrs_fft_bf mrs_fft_cmul,$(BLOCK)),)
BLOCK_LISTS ?= rtl/mrs_common.f rtl/mrs_fft.f
else ifneq ($(filter mrs_angle_%,$(BLOCK)),)
BLOCK_LISTS ?= rtl/mrs_common.f rtl/mrs_fft.f rtl/mrs_angle.f
else ifneq ($(filter mrs_ingest_%,$(BLOCK)),)
BLOCK_LISTS ?= rtl/mrs_common.f rtl/mrs_ingest.f
else ifneq ($(filter mrs_nci_%,$(BLOCK)),)
BLOCK_LISTS ?= rtl/mrs_common.f rtl/mrs_nci.f
else ifeq ($(BLOCK),mrs_reset_sync)
BLOCK_LISTS ?= rtl/mrs_common.f
else ifeq ($(BLOCK),mrs_sink_route)
BLOCK_LISTS ?= rtl/mrs_common.f rtl/mrs_sequencer.f
else
BLOCK_LISTS ?= rtl/mrs_common.f rtl/$(BLOCK).f
endif
LIST_FILES := $(addprefix $(REPO_ROOT)/,$(BLOCK_LISTS))
ifneq ($(filter-out $(wildcard $(LIST_FILES)),$(LIST_FILES)),)
$(error no file list $(filter-out $(wildcard $(LIST_FILES)),$(LIST_FILES)) for $(BLOCK))
endif
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell cat $(LIST_FILES) | grep -v -e '^[-+]' -e '^ *$$' -e '^ *//'))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,$(REPO_ROOT)/%,$(shell cat $(LIST_FILES) | grep "^+incdir+"))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Reduced sizes for layout
# make pnr builds with SIZE=reduced, because the stock flow lays out at most
# 40,000 cells. Every other target builds the full size of the RTL defaults.
# make reduced-tests reads the size variables below by name, so keep each
# one on a line of its own as NAME := value.
SIZE ?= full
INGEST_LANES := 4
ANGLE_LOG_MAX_AZIMUTH := 4
REDUCED_PARAMS :=
ifeq ($(BLOCK),mrs_fft)
# 16 points, the largest transform size below 40,000 cells
FFT_LOG_MAX_SIZE := 4
REDUCED_PARAMS := LogMaxSize $(FFT_LOG_MAX_SIZE)
else ifeq ($(BLOCK),mrs_ingest)
# 4 of 16 lanes, the fewest the pair engine takes, leaves 46,886 cells, so the unit is laid out by submodule
REDUCED_PARAMS := NumLanes $(INGEST_LANES)
else ifeq ($(BLOCK),mrs_cfar)
# 16 training cells per side, the ordered-statistic slots hold most cells
CFAR_MAX_TRAIN := 16
REDUCED_PARAMS := MaxTrain $(CFAR_MAX_TRAIN)
else ifeq ($(BLOCK),mrs_cube_writer)
# One tile and one beat per packer queue, whose wide entries hold most flops
CUBE_WRITER_PACKER_DEPTH := 1
REDUCED_PARAMS := PackerDepth $(CUBE_WRITER_PACKER_DEPTH)
else ifeq ($(BLOCK),mrs_doppler_reader)
# One read burst outstanding, the queue of outstanding bursts holds most flops
DOPPLER_READER_MAX_READ_BURSTS := 1
REDUCED_PARAMS := MaxReadBursts $(DOPPLER_READER_MAX_READ_BURSTS)
else ifeq ($(BLOCK),mrs_angle)
# 16-point azimuth leaves 169,702 cells and 8 points 166,582, so the unit is laid out by submodule
REDUCED_PARAMS := LogMaxAzimuth $(ANGLE_LOG_MAX_AZIMUTH)
else ifeq ($(BLOCK),mrs_angle_lane)
# 16-point azimuth leaves 62,869 cells and 8 points would save only 647, so the lane is laid out by submodule
REDUCED_PARAMS := LogMaxAzimuth $(ANGLE_LOG_MAX_AZIMUTH)
else ifeq ($(BLOCK),mrs_angle_spectra)
# 16-point azimuth, the size of the lane it sits in, shrinks the power lines
REDUCED_PARAMS := LogMaxAzimuth $(ANGLE_LOG_MAX_AZIMUTH)
else ifneq ($(filter mrs_ingest_front mrs_ingest_blank mrs_ingest_lanes mrs_ingest_input,$(BLOCK)),)
# Submodules of the ingest with the lane count of its reduced build
REDUCED_PARAMS := NumLanes $(INGEST_LANES)
endif

# Stages of the FFT laid out on their own, with the parameters of the
# 4,096-point pipeline's entry stage (u_entry_bf and u_entry_cmul in
# mrs_fft). They are full size at both sizes: the butterfly holds the
# 2,048-sample RAM delay line, the multiplier the 4,096-point twiddle ROM.
# The tag width is the width of mrs_pkg::fft_tag_t.
FFT_TAG_WIDTH := 22
ifeq ($(BLOCK),mrs_fft_bf)
REDUCED_PARAMS := Delay 2048 UseRam 1
FULL_PARAMS := $(REDUCED_PARAMS)
else ifeq ($(BLOCK),mrs_fft_cmul)
REDUCED_PARAMS := LogResolution 12 SideWidth $(FFT_TAG_WIDTH)
FULL_PARAMS := $(REDUCED_PARAMS)
endif
ifeq ($(filter full reduced,$(SIZE)),)
$(error SIZE must be full or reduced, not $(SIZE))
endif
ifeq ($(SIZE),reduced)
export VERILOG_TOP_PARAMS = $(REDUCED_PARAMS)
else ifneq ($(FULL_PARAMS),)
export VERILOG_TOP_PARAMS = $(FULL_PARAMS)
endif

# Read SystemVerilog with slang, the ORFS script defines SYNTHESIS
export SYNTH_HDL_FRONTEND = slang

# Skip the generic abc pass of synth, the flow maps with its own abc script
export SYNTH_ARGS = -noabc

# Keep the carry-lookahead adders, the full-adder map is slower on asap7
export ADDER_MAP_FILE :=

# Repair hold to 20 ps rather than 0 after CTS and global routing, because
# with a repair to 0 the detailed-routing parasitics leave a flop-to-RAM path
# of the FFT entry butterfly 1.6 ps short at BC. make pnr repairs a block
# with macros to 50 ps (PNR_MACRO_HOLD_MARGIN in syn/Makefile).
export HOLD_SLACK_MARGIN = 20

# Time reset recovery and removal in every stage that places, sizes or
# repairs, as the report step does
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/reset_checks.tcl
export PRE_RESIZE_TCL = $(SYN_DIR)/reset_checks.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(SYN_DIR)/reset_checks.tcl
export PRE_CTS_TCL = $(SYN_DIR)/reset_checks.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/reset_checks.tcl

# Report the worst corner, keep the fast one for hold
export CORNER = WC
export CORNERS = WC BC

# RAM macros behind mrs_ram_sp
FAKERAMS = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Space the macros 5 um from the core edges and 10 um from each other. The
# flow reads this halo only in its own macro placer, so it keeps no cell out
# of the channels between macros. The rows for cells stop MACRO_ROWS_HALO_X
# short of a macro's side, 2 um on this platform.
export MACRO_PLACE_HALO = 5 5

# Stop the rows 5 um short of every macro side in the Doppler reader, whose
# 69 macros and 2,912 I/O pins left cells crowding the pin columns and its
# global and detailed routing congested there
ifeq ($(BLOCK),mrs_doppler_reader)
export MACRO_ROWS_HALO_X = 5
endif

# Place the macros by script in rows from the top of the core, snapped so
# their M4 pins sit on tracks. The flow's macro placer needs 17 minutes or
# more for the 28 macros of the host port and does not finish the 260 of the
# NCI, and the units' macros are many copies of a few RAMs that need no search.
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_grid.tcl

# Global routing with more spare tracks than the platform keeps
export FASTROUTE_TCL = $(SYN_DIR)/fastroute.tcl

# Place I/O pins on every track of M4 and M5, because a small unit's buses
# run to several thousand pins, more than its edge holds at every second track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Size the core for the macros with their halos
# The flow counts macro area but not halo area in the utilization, so a unit
# whose macros are small and many (the NCI holds 260, the peak stage 80) needs
# a quarter of the core for cells and macros to leave room for the halos.
# Units with few or no macros only spread their cells wider at this value.
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY ?= 0.60

# Let constant tables and fixed-index registers through the flow memory check,
# which counts them as RAMs. mem_check.py holds real RAMs to 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 65536

# Give the ingest front end a die wide enough for its 2,009 pins at every
# second track. At 25 % its 2,668 pin slots are three quarters full, and the
# clock pin's wire on M5 comes too close to the neighbouring data pins.
ifeq ($(BLOCK),mrs_ingest_front)
export CORE_UTILIZATION = 8
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# The same for the angle pass control and its 2,205 pins, whose 287 um2 of
# cells at 25 % left a die of 32.2 um and two spacing violations between the
# clock pin's M5 wire and its neighbours. At 6 % its edge holds about 2,800
# pins two tracks apart.
ifeq ($(BLOCK),mrs_angle_pass)
export CORE_UTILIZATION = 6
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# Keep the CFAR's 2,089 pins two tracks apart, because at every track the
# clock pin's wire on M5 left two spacing violations with its neighbours on
# the die edge. Its edge has 6,168 slots at that spacing.
ifeq ($(BLOCK),mrs_cfar)
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif
