# Ingest unit cocotb testbench

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_ROOT)/dv/tb/ingest
BUILD_DIR ?= $(REPO_ROOT)/build/tb/ingest
SEED ?= 7

ifndef INNER

.PHONY: all clean

all:
	@echo "=== unit ingest blanking"
	rm -f $(BUILD_DIR)/results.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile INNER=1 BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) sim

clean:
	rm -rf $(BUILD_DIR)

else

# Collect sources from the file lists
FILE_LISTS := $(addprefix $(REPO_ROOT)/rtl/,mrs_common.f mrs_ingest.f mrs_checkers.f)
LISTED := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' $(FILE_LISTS))
RTL_SOURCES := $(foreach file,$(LISTED),$(if $(filter /%,$(file)),$(file),$(REPO_ROOT)/$(file)))

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = mrs_ingest_tb
COCOTB_TEST_MODULES = test_ingest_blank
COCOTB_RESULTS_FILE = $(BUILD_DIR)/results.xml
SIM_BUILD = $(BUILD_DIR)/sim_build
VERILOG_SOURCES = $(RTL_SOURCES) $(TB_DIR)/mrs_ingest_tb.sv
VERILOG_SOURCES := $(REPO_ROOT)/rtl/pkg/mrs_pkg.sv $(filter-out %/mrs_pkg.sv,$(VERILOG_SOURCES))
EXTRA_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
BUILD_ARGS += -j 2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export PYTHONPATH := $(TB_DIR):$(PYTHONPATH)

# Count lines, branches and cover properties in a coverage build
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user --output-split-cfuncs 1000 $(REPO_ROOT)/dv/coverage/exclusions.vlt
  CUSTOM_COMPILE_DEPS += $(if $(VERILOG_SOURCES),$(REPO_ROOT)/dv/coverage/exclusions.vlt)
  COCOTB_PLUSARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

endif
