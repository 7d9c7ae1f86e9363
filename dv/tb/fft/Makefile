# FFT and reorder cocotb testbench

GROUPS := exact rate numeric ring reduced reduced8

TB_TOPLEVEL := mrs_fft_tb
TB_LISTS := mrs_common.f mrs_fft.f mrs_reorder.f mrs_checkers.f
TB_SOURCES := mrs_fft_tb.sv
TB_MODULE_PREFIX := test_fft_

# Builds of the flow proofs, the 16-point FFT with a 32-entry ring and with
# the 8-point reorder of 16 entries, each in its own folder
OWN_BUILD_GROUPS := reduced reduced8 layout layout8
TB_PARAMETERS_reduced := -GLogMaxSize=4 -GDescEntries=8 -GRingEntries=32
TB_PARAMETERS_reduced8 := -GLogMaxSize=4 -GDescEntries=8 -GRingLogMaxSize=3 -GRingEntries=16

# The FFT of make pnr keeps its full descriptor FIFO. It runs by name only,
# against the two reorders of the groups above, whose tests expect 16 points.
FFT_LOG_MAX_SIZE ?= 4
NAMED_GROUPS := layout layout8
TB_PARAMETERS_layout := -GLogMaxSize=$(FFT_LOG_MAX_SIZE) -GRingEntries=32
TB_PARAMETERS_layout8 := -GLogMaxSize=$(FFT_LOG_MAX_SIZE) -GRingLogMaxSize=3 -GRingEntries=16
TB_MODULE_layout := test_fft_reduced,test_fft_rate
TB_MODULE_layout8 := test_fft_reduced8

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
