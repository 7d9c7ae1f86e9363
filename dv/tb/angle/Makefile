# Angle unit cocotb testbench

GROUPS := angle

TB_TOPLEVEL := mrs_angle_tb
TB_LISTS := mrs_common.f mrs_fft.f mrs_angle.f
TB_CHECKERS := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_angle_chk mrs_angle_bind
TB_SOURCES := mrs_angle_tb.sv

# Largest azimuth transform of the build, the tests refuse larger ones
ANGLE_LOG_MAX_AZIMUTH ?= 8
export ANGLE_LOG_MAX_AZIMUTH
TB_PARAMETERS := -GLogMaxAzimuth=$(ANGLE_LOG_MAX_AZIMUTH)

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
