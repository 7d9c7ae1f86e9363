# Ingest unit cocotb testbench

GROUPS := ingest_blank

TB_TOPLEVEL := mrs_ingest_tb
TB_LISTS := mrs_common.f mrs_ingest.f mrs_checkers.f
TB_SOURCES := mrs_ingest_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
