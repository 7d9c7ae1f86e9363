# Host port cocotb testbench

GROUPS := host
SEED ?= 11

TB_TOPLEVEL := mrs_host_tb
TB_LISTS := mrs_common.f mrs_host.f
TB_CHECKERS := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_host_chk mrs_host_bind
TB_SOURCES := mrs_host_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
