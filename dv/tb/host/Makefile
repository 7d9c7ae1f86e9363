# Host port cocotb testbench

GROUPS := host reduced reduced4
SEED ?= 11
BUILD_PER_GROUP := 1

TB_TOPLEVEL := mrs_host_tb
TB_LISTS := mrs_common.f mrs_host.f
TB_CHECKERS := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_host_chk mrs_host_bind
TB_SOURCES := mrs_host_tb.sv

# Builds of the size limits, at the make gate-top sizes of mrs_top and at the
# smallest FFT, which also cuts the azimuth and elevation sizes
TB_PARAMETERS_reduced := -GFftLogMaxSize=8 -GAngleLogMaxAzimuth=3 -GIngestNumLanes=4
TB_PARAMETERS_reduced4 := -GFftLogMaxSize=4 -GAngleLogMaxAzimuth=8
TB_MODULE_reduced := test_host_reduced
TB_MODULE_reduced4 := test_host_reduced4

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
