# Synthesis and post-synthesis timing

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := synth

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))
BUILD ?= $(ROOT)/build
SYN_WORK ?= $(BUILD)/syn
PYTHON ?= python3

BLOCK ?= mrs_fft

# Limit of a RAM built from flops, as in mrs_ram_sp
FLOP_BITS_MAX := 4096

ORFS_DIRS := $(SYN_WORK)/%s/asap7/$(BLOCK)/base
RESULTS := $(subst %s,results,$(ORFS_DIRS))
REPORTS := $(subst %s,reports,$(ORFS_DIRS))
LOGS := $(subst %s,logs,$(ORFS_DIRS))

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk BLOCK=$(BLOCK) WORK_HOME=$(SYN_WORK)

# Keep the abc temporary folder short and give abc a terminal type, because
# abc can hang with a long TMPDIR or with TERM unset or dumb
export TMPDIR := $(SYN_WORK)/tmp
export TERM := $(if $(filter-out dumb,$(TERM)),$(TERM),xterm)

.PHONY: synth synth-only timing clean

synth: synth-only timing

# Synthesize the block and check its memories
synth-only:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "synth: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(TMPDIR)
	@echo "synth: $(BLOCK), work files in $(SYN_WORK)"
	@$(ORFS) clean_synth > /dev/null
	@$(ORFS) synth > $(SYN_WORK)/$(BLOCK)_synth.log 2>&1 || \
	  { tail -n 20 $(SYN_WORK)/$(BLOCK)_synth.log; echo "synth: $(BLOCK) failed, log in $(SYN_WORK)/$(BLOCK)_synth.log"; exit 1; }
	@$(PYTHON) $(SYN_DIR)/mem_check.py --max-bits $(FLOP_BITS_MAX) $(RESULTS)/mem.json
	@awk '/ cells$$/ { print "synth: $(BLOCK) " $$1 " cells" } \
	  /fakeram/ { print "synth: $(BLOCK) " $$1 " macros " $$3 } \
	  /Chip area for module/ { print "synth: $(BLOCK) area " $$NF " um2" }' $(REPORTS)/synth_stat.txt

# Time the netlist at the slow corner
timing:
	@echo "timing: $(BLOCK), reports in $(REPORTS)"
	@$(ORFS) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl RUN_LOG_NAME_STEM=timing > /dev/null 2>&1 || \
	  echo "timing: openroad exited with an error"
	@grep -e '^timing:' -e 'ERROR' -e '^Error' $(LOGS)/timing.log
	@grep -q '^timing: .* met$$' $(LOGS)/timing.log

clean:
	rm -rf $(SYN_WORK)
