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
else
BLOCK_LISTS ?= rtl/mrs_common.f rtl/$(BLOCK).f
endif
LIST_FILES := $(addprefix $(REPO_ROOT)/,$(BLOCK_LISTS))
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell cat $(LIST_FILES) | grep -v -e '^[-+]' -e '^ *$$' -e '^ *//'))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,$(REPO_ROOT)/%,$(shell cat $(LIST_FILES) | grep "^+incdir+"))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Reduced sizes for layout
# make pnr builds with SIZE=reduced, because the stock flow lays out at most
# 40,000 cells. Every other target builds the full size of the RTL defaults.
SIZE ?= full
REDUCED_PARAMS :=
ifeq ($(BLOCK),mrs_fft)
# 16 points, the largest transform size below 40,000 cells
FFT_LOG_MAX_SIZE := 4
REDUCED_PARAMS := LogMaxSize $(FFT_LOG_MAX_SIZE)
else ifeq ($(BLOCK),mrs_ingest)
# 4 of 16 lanes, the fewest the pair engine takes, still above 40,000 cells
INGEST_LANES := 4
REDUCED_PARAMS := NumLanes $(INGEST_LANES)
else ifeq ($(BLOCK),mrs_angle)
# 16-point azimuth transforms, the power lines shrink but the unit stays above 40,000 cells
ANGLE_LOG_MAX_AZIMUTH := 4
REDUCED_PARAMS := LogMaxAzimuth $(ANGLE_LOG_MAX_AZIMUTH)
endif
ifeq ($(SIZE),reduced)
export VERILOG_TOP_PARAMS = $(REDUCED_PARAMS)
else ifneq ($(SIZE),full)
$(error SIZE must be full or reduced, not $(SIZE))
endif

# Read SystemVerilog with slang, the ORFS script defines SYNTHESIS
export SYNTH_HDL_FRONTEND = slang

# Skip the generic abc pass of synth, the flow maps with its own abc script
export SYNTH_ARGS = -noabc

# Keep the carry-lookahead adders, the full-adder map is slower on asap7
export ADDER_MAP_FILE :=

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

# Keep 5 um of standard-cell-free space around every macro, so the dense M4
# pins on the macro's edge can escape before they meet standard-cell pins
export MACRO_PLACE_HALO = 5 5

# Global routing with more spare tracks than the platform keeps
export FASTROUTE_TCL = $(SYN_DIR)/fastroute.tcl

# Floorplan defaults for later stages
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Let constant tables and fixed-index registers through the flow memory check,
# which counts them as RAMs. mem_check.py holds real RAMs to 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 65536
