# FFT and reorder cocotb testbench

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_ROOT)/dv/tb/fft
BUILD_DIR ?= $(REPO_ROOT)/build/tb_fft
SEED ?= 7
GROUPS := exact rate numeric ring reduced reduced8
FULL_GROUPS := exact rate numeric ring
REDUCED_GROUPS := reduced reduced8

# Builds of the flow proofs, the 16-point FFT with a 32-entry ring and with
# the 8-point reorder of 16 entries
PARAMETERS_reduced := -GLogMaxSize=4 -GDescEntries=8 -GRingEntries=32
PARAMETERS_reduced8 := -GLogMaxSize=4 -GDescEntries=8 -GRingLogMaxSize=3 -GRingEntries=16

.PHONY: all compile clean $(GROUPS)

ifndef GROUP

all: $(GROUPS)

compile:
	$(MAKE) -f $(TB_DIR)/Makefile GROUP=compile BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) compile_inner

$(FULL_GROUPS): compile
	rm -f $(BUILD_DIR)/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_fft_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_$@.xml sim

# Build and run each reduced size in its own folder
$(REDUCED_GROUPS):
	$(MAKE) -f $(TB_DIR)/Makefile GROUP=compile BUILD_DIR=$(BUILD_DIR)/$@ SEED=$(SEED) \
	  BUILD_PARAMETERS="$(PARAMETERS_$@)" compile_inner
	rm -f $(BUILD_DIR)/$@/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR)/$@ SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_fft_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/$@/results_$@.xml sim

clean:
	rm -rf $(BUILD_DIR)

else

# Collect sources from the file lists
FILE_LISTS := $(addprefix $(REPO_ROOT)/rtl/,mrs_common.f mrs_fft.f mrs_reorder.f mrs_checkers.f)
LISTED := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*-/d' $(FILE_LISTS))
RTL_SOURCES := $(foreach file,$(LISTED),$(if $(filter /%,$(file)),$(file),$(REPO_ROOT)/$(file)))

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = mrs_fft_tb
SIM_BUILD = $(BUILD_DIR)/sim_build
VERILOG_SOURCES = $(RTL_SOURCES) $(TB_DIR)/mrs_fft_tb.sv
VERILOG_SOURCES := $(REPO_ROOT)/rtl/pkg/mrs_pkg.sv $(filter-out %/mrs_pkg.sv,$(VERILOG_SOURCES))

# Run the groups on the model built by compile, so parallel groups never rebuild it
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
