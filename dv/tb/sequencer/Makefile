# Sequencer input engine cocotb testbench

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_ROOT)/dv/tb/sequencer
BUILD_DIR ?= $(REPO_ROOT)/build/tb/sequencer
SEED ?= 7
GROUPS := input

.PHONY: all compile clean $(GROUPS)

ifndef GROUP

all: $(GROUPS)

compile:
	$(MAKE) -f $(TB_DIR)/Makefile GROUP=compile BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) compile_inner

$(GROUPS): compile
	rm -f $(BUILD_DIR)/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_sequencer_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_$@.xml sim

clean:
	rm -rf $(BUILD_DIR)

else

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = mrs_sequencer_input_tb
SIM_BUILD = $(BUILD_DIR)/sim_build
VERILOG_SOURCES = $(REPO_ROOT)/rtl/pkg/mrs_pkg.sv $(REPO_ROOT)/rtl/sequencer/mrs_sequencer_input.sv \
  $(TB_DIR)/mrs_sequencer_input_tb.sv

# Run the groups on the model built by compile, so parallel groups never rebuild it
ifneq ($(GROUP),compile)
  VERILOG_SOURCES :=
endif
EXTRA_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
BUILD_ARGS += -j 2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export PYTHONPATH := $(TB_DIR):$(PYTHONPATH)

include $(shell cocotb-config --makefiles)/Makefile.sim

compile_inner: $(SIM_BUILD)/Vtop

endif
