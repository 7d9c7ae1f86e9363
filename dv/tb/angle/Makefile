# Angle unit cocotb testbench

GROUPS := angle

TB_TOPLEVEL := mrs_angle_tb
TB_LISTS := mrs_common.f mrs_fft.f mrs_angle.f
TB_CHECKERS := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_angle_chk mrs_angle_bind
TB_SOURCES := mrs_angle_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
