# NCI cocotb testbench

GROUPS := nci

TB_TOPLEVEL := mrs_nci_tb
TB_LISTS := mrs_common.f mrs_nci.f
TB_CHECKERS := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_nci_chk mrs_nci_bind
TB_SOURCES := mrs_nci_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
