# NCI, CFAR and peak cocotb testbench

GROUPS := detect ddm
TB_MODULE_ddm := test_detect_ddm

TB_TOPLEVEL := mrs_detect_tb
TB_LISTS := mrs_common.f mrs_nci.f mrs_cfar.f mrs_peak.f
TB_CHECKERS := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_nci_chk mrs_nci_bind \
  mrs_cfar_chk mrs_cfar_bind mrs_peak_chk mrs_peak_bind
TB_SOURCES := mrs_detect_tb.sv

# Training cells per side of the CFAR build, the tests refuse wider windows
CFAR_MAX_TRAIN ?= 32
TB_PARAMETERS := -GCfarMaxTrain=$(CFAR_MAX_TRAIN)

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
