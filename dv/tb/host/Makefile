# Host port cocotb testbench

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_ROOT)/dv/tb/host
BUILD_DIR ?= $(REPO_ROOT)/build/tb_host
SEED ?= 11
GROUPS := host reduced reduced4
REDUCED_GROUPS := reduced reduced4

# Builds of the size limits, at the make gate-top sizes of mrs_top and at the
# smallest FFT, which also cuts the azimuth and elevation sizes
PARAMETERS_reduced := -GFftLogMaxSize=8 -GAngleLogMaxAzimuth=4
PARAMETERS_reduced4 := -GFftLogMaxSize=4 -GAngleLogMaxAzimuth=8

.PHONY: all compile clean $(GROUPS)

ifndef GROUP

all: $(GROUPS)

compile:
	$(MAKE) -f $(TB_DIR)/Makefile GROUP=compile BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) compile_inner

host: compile
	rm -f $(BUILD_DIR)/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_$@.xml sim

# Build and run each reduced size in its own folder
$(REDUCED_GROUPS):
	$(MAKE) -f $(TB_DIR)/Makefile GROUP=compile BUILD_DIR=$(BUILD_DIR)/$@ SEED=$(SEED) \
	  BUILD_PARAMETERS="$(PARAMETERS_$@)" compile_inner
	rm -f $(BUILD_DIR)/$@/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR)/$@ SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_host_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/$@/results_$@.xml sim

clean:
	rm -rf $(BUILD_DIR)

else

# Take the common modules and the host from their lists, then the host checkers
LISTED := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' $(REPO_ROOT)/rtl/mrs_common.f $(REPO_ROOT)/rtl/mrs_host.f)
RTL_SOURCES := $(foreach file,$(LISTED),$(if $(filter /%,$(file)),$(file),$(REPO_ROOT)/$(file)))
CHECKER_NAMES := mrs_handshake_chk mrs_fifo_chk mrs_ram_1r1w_chk mrs_common_bind mrs_host_chk mrs_host_bind
CHECKER_SOURCES := $(foreach name,$(CHECKER_NAMES),$(REPO_ROOT)/rtl/checkers/$(name).sv)

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = mrs_host_tb
SIM_BUILD = $(BUILD_DIR)/sim_build
VERILOG_SOURCES = $(RTL_SOURCES) $(CHECKER_SOURCES) $(TB_DIR)/mrs_host_tb.sv

# Run the groups on the model built by compile
ifneq ($(GROUP),compile)
  VERILOG_SOURCES :=
endif
EXTRA_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
COMPILE_ARGS += $(BUILD_PARAMETERS)
BUILD_ARGS += -j 2
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
export PYTHONPATH := $(REPO_ROOT)/dv/model:$(TB_DIR):$(PYTHONPATH)

# Count lines, branches and cover properties in a coverage build, one data file a group
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user --output-split-cfuncs 1000 $(REPO_ROOT)/dv/coverage/exclusions.vlt
  CUSTOM_COMPILE_DEPS += $(if $(VERILOG_SOURCES),$(REPO_ROOT)/dv/coverage/exclusions.vlt)
  COCOTB_PLUSARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage_$(GROUP).dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

compile_inner: $(SIM_BUILD)/Vtop

endif
