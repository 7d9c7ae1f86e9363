# Ingest unit cocotb testbench

GROUPS := ingest_blank ingest_ddm

TB_TOPLEVEL := mrs_ingest_tb
TB_LISTS := mrs_common.f mrs_ingest.f mrs_checkers.f
TB_SOURCES := mrs_ingest_tb.sv

# Lanes of the ingest build, which the tests read too
INGEST_NUM_LANES ?= 16
export INGEST_NUM_LANES
TB_PARAMETERS := -GIngestNumLanes=$(INGEST_NUM_LANES)

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk
