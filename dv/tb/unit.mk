# Unit cocotb testbench rules

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
TB_DIR := $(abspath $(dir $(firstword $(MAKEFILE_LIST))))
TB_NAME := $(notdir $(TB_DIR))
BUILD_DIR ?= $(REPO_ROOT)/build/tb/$(TB_NAME)
SEED ?= 7
TB_WARNINGS ?= -Wno-fatal
TB_MODULE_PREFIX ?= test_

# Threads of the Verilator build. Under a parallel make the C++ build takes
# free job slots of the calling make instead, so it never adds to them.
BUILD_THREADS ?= $(if $(filter -j%,$(MAKEFLAGS)),,2)

.PHONY: all compile clean $(GROUPS) $(NAMED_GROUPS)

# Give every group a simulator of its own when the unit asks for it
ifdef BUILD_PER_GROUP
  OWN_BUILD_GROUPS := $(GROUPS) $(NAMED_GROUPS)
endif

ifndef GROUP

all: $(GROUPS)

# Build once for the groups that share a simulator
SHARED_GROUPS := $(filter-out $(OWN_BUILD_GROUPS),$(GROUPS) $(NAMED_GROUPS))
ifneq ($(SHARED_GROUPS),)
compile:
	$(MAKE) -f $(TB_DIR)/Makefile GROUP=compile BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) compile_inner

$(SHARED_GROUPS): compile
endif

$(GROUPS) $(NAMED_GROUPS):
	@echo "=== $(TB_NAME) group $@"
	rm -f $(BUILD_DIR)/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) \
	  COCOTB_TEST_MODULES=$(or $(TB_MODULE_$@),$(TB_MODULE_PREFIX)$@) COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_$@.xml sim

clean:
	rm -rf $(BUILD_DIR)

else

# Take a TB_ variable of this group, or the unit's when the group has none
pick = $(if $(filter undefined,$(origin $(1)_$(GROUP))),$($(1)),$($(1)_$(GROUP)))

# Take the file lists, then the further RTL, the checkers and the testbench
TB_LIST_FILES := $(addprefix $(REPO_ROOT)/rtl/,$(call pick,TB_LISTS))
LISTED := $(if $(TB_LIST_FILES),$(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' $(TB_LIST_FILES)))
RTL_SOURCES := $(foreach file,$(LISTED) $(call pick,TB_RTL),$(if $(filter /%,$(file)),$(file),$(REPO_ROOT)/$(file)))
CHECKER_SOURCES := $(foreach name,$(call pick,TB_CHECKERS),$(REPO_ROOT)/rtl/checkers/$(name).sv)

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = $(call pick,TB_TOPLEVEL)
VERILOG_SOURCES = $(RTL_SOURCES) $(CHECKER_SOURCES) $(addprefix $(TB_DIR)/,$(call pick,TB_SOURCES))

ifneq ($(filter $(GROUP),$(OWN_BUILD_GROUPS)),)
  SIM_BUILD = $(BUILD_DIR)/$(GROUP)
else
  SIM_BUILD = $(BUILD_DIR)/sim_build

  # Run the groups on the model built by compile, so parallel groups never rebuild it
  ifneq ($(GROUP),compile)
    VERILOG_SOURCES :=
  endif
endif

EXTRA_ARGS += --assert --x-assign unique --x-initial unique $(TB_WARNINGS)
COMPILE_ARGS += $(call pick,TB_PARAMETERS)
BUILD_ARGS += $(if $(BUILD_THREADS),-j $(BUILD_THREADS))
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
COCOTB_PLUSARGS += $(call pick,TB_PLUSARGS)
export PYTHONPATH := $(REPO_ROOT)/dv/model:$(REPO_ROOT)/dv/tb:$(TB_DIR):$(PYTHONPATH)
export TB_SEED := $(SEED)
$(foreach setting,$(call pick,TB_ENV),$(eval export $(setting)))

# Run only the named tests of the group's modules when TB_TESTS is given. The
# quotes stay in the value, because cocotb puts it on a shell command line.
ifneq ($(strip $(TB_TESTS)),)
  test_names := $(strip $(TB_TESTS))
  space := $(subst ,, )
  COCOTB_TEST_FILTER := '\.($(subst $(space),|,$(test_names)))$$'
endif

# Count lines, branches and cover properties in a coverage build, one data file a group
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user --output-split-cfuncs 1000 $(REPO_ROOT)/dv/coverage/exclusions.vlt
  CUSTOM_COMPILE_DEPS += $(if $(VERILOG_SOURCES),$(REPO_ROOT)/dv/coverage/exclusions.vlt)
  COCOTB_PLUSARGS += +verilator+coverage+file+$(BUILD_DIR)/coverage_$(GROUP).dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

compile_inner: $(SIM_BUILD)/Vtop

endif
