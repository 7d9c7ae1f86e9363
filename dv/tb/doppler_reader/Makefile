# Doppler reader cocotb testbench

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_ROOT)/dv/tb/doppler_reader
BUILD_DIR ?= $(REPO_ROOT)/build/tb_doppler_reader
SEED ?= 7
GROUPS := doppler_reader buffer_full abort_latency

.PHONY: all compile clean $(GROUPS)

ifndef GROUP

all: $(GROUPS)

compile:
	$(MAKE) -f $(TB_DIR)/Makefile GROUP=compile BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) compile_inner

$(GROUPS): compile
	rm -f $(BUILD_DIR)/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_$@.xml sim

clean:
	rm -rf $(BUILD_DIR)

else

# Take the common modules and the unit from their lists, then their checkers
LISTED := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' $(REPO_ROOT)/rtl/mrs_common.f \
  $(REPO_ROOT)/rtl/mrs_doppler_reader.f)
RTL_SOURCES := $(foreach file,$(LISTED),$(if $(filter /%,$(file)),$(file),$(REPO_ROOT)/$(file)))
CHECKER_NAMES := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind \
  mrs_doppler_reader_chk mrs_doppler_reader_bind
CHECKER_SOURCES := $(wildcard $(foreach name,$(CHECKER_NAMES),$(REPO_ROOT)/rtl/checkers/$(name).sv))

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = mrs_doppler_reader_tb
SIM_BUILD = $(BUILD_DIR)/sim_build
VERILOG_SOURCES = $(RTL_SOURCES) $(CHECKER_SOURCES) $(TB_DIR)/mrs_doppler_reader_tb.sv

# Run the groups on the model built by compile, so parallel groups never rebuild it
ifneq ($(GROUP),compile)
  VERILOG_SOURCES :=
endif
EXTRA_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
BUILD_ARGS += -j 2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export PYTHONPATH := $(REPO_ROOT)/dv/model:$(TB_DIR):$(PYTHONPATH)
export TB_SEED := $(SEED)

# Count lines, branches and cover properties in a coverage build, one data file a group
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user --output-split-cfuncs 1000 $(REPO_ROOT)/dv/coverage/exclusions.vlt
  CUSTOM_COMPILE_DEPS += $(if $(VERILOG_SOURCES),$(REPO_ROOT)/dv/coverage/exclusions.vlt)
  COCOTB_PLUSARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage_$(GROUP).dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

compile_inner: $(SIM_BUILD)/Vtop

endif
