# Doppler reader cocotb testbench

GROUPS := doppler_reader buffer_full abort_latency

TB_TOPLEVEL := mrs_doppler_reader_tb
TB_LISTS := mrs_common.f mrs_doppler_reader.f
TB_CHECKERS := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_doppler_reader_chk \
  mrs_doppler_reader_bind
TB_SOURCES := mrs_doppler_reader_tb.sv

# Outstanding read bursts of the build, which the tests read too
DOPPLER_READER_MAX_READ_BURSTS ?= 32
export DOPPLER_READER_MAX_READ_BURSTS
TB_PARAMETERS := -GReadBursts=$(DOPPLER_READER_MAX_READ_BURSTS)

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
