# Sequencer cocotb testbenches

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_ROOT)/dv/tb/sequencer
BUILD_DIR ?= $(REPO_ROOT)/build/tb/sequencer
SEED ?= 7
GROUPS := input frames

.PHONY: all clean $(GROUPS)

ifndef GROUP

all: $(GROUPS)

# Each group has a top of its own, so each builds its own simulator
$(GROUPS):
	rm -f $(BUILD_DIR)/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_sequencer_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_$@.xml sim

clean:
	rm -rf $(BUILD_DIR)

else

ifeq ($(GROUP),input)
  COCOTB_TOPLEVEL = mrs_sequencer_input_tb
  VERILOG_SOURCES = $(REPO_ROOT)/rtl/pkg/mrs_pkg.sv $(REPO_ROOT)/rtl/sequencer/mrs_sequencer_input.sv \
    $(TB_DIR)/mrs_sequencer_input_tb.sv
else ifeq ($(GROUP),frames)
  # Take the common and sequencer lists, then the sequencer checker and its helpers
  LISTED := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' $(REPO_ROOT)/rtl/mrs_common.f \
    $(REPO_ROOT)/rtl/mrs_sequencer.f)
  CHECKER_NAMES := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_sequencer_chk \
    mrs_sequencer_range_chk \
    mrs_sequencer_bind
  COCOTB_TOPLEVEL = mrs_sequencer_tb
  VERILOG_SOURCES = $(foreach file,$(LISTED),$(if $(filter /%,$(file)),$(file),$(REPO_ROOT)/$(file))) \
    $(foreach name,$(CHECKER_NAMES),$(REPO_ROOT)/rtl/checkers/$(name).sv) $(TB_DIR)/mrs_sequencer_tb.sv
else
  $(error unknown GROUP '$(GROUP)')
endif

SIM = verilator
TOPLEVEL_LANG = verilog
SIM_BUILD = $(BUILD_DIR)/$(GROUP)
EXTRA_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
BUILD_ARGS += -j 2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export PYTHONPATH := $(TB_DIR):$(PYTHONPATH)

# Count lines, branches and cover properties in a coverage build, one data file a group
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user --output-split-cfuncs 1000 $(REPO_ROOT)/dv/coverage/exclusions.vlt
  CUSTOM_COMPILE_DEPS += $(if $(VERILOG_SOURCES),$(REPO_ROOT)/dv/coverage/exclusions.vlt)
  COCOTB_PLUSARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage_$(GROUP).dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

endif
