# Sequencer cocotb testbenches

GROUPS := input frames reduced
BUILD_PER_GROUP := 1

# Input engine alone
TB_TOPLEVEL_input := mrs_sequencer_input_tb
TB_RTL_input := rtl/pkg/mrs_pkg.sv rtl/sequencer/mrs_sequencer_input.sv
TB_SOURCES_input := mrs_sequencer_input_tb.sv
TB_MODULE_input := test_sequencer_input

# Whole sequencer with its checkers
TB_TOPLEVEL_frames := mrs_sequencer_tb
TB_LISTS_frames := mrs_common.f mrs_sequencer.f
TB_CHECKERS_frames := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_sequencer_chk \
  mrs_sequencer_range_chk mrs_sequencer_bind
TB_SOURCES_frames := mrs_sequencer_tb.sv
TB_MODULE_frames := test_sequencer_frames

# Whole sequencer at the smallest FFT, which also cuts the azimuth size
TB_TOPLEVEL_reduced := $(TB_TOPLEVEL_frames)
TB_LISTS_reduced := $(TB_LISTS_frames)
TB_CHECKERS_reduced := $(TB_CHECKERS_frames)
TB_SOURCES_reduced := $(TB_SOURCES_frames)
TB_PARAMETERS_reduced := -GFftLogMaxSize=4 -GAngleLogMaxAzimuth=8
TB_MODULE_reduced := test_sequencer_reduced

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
