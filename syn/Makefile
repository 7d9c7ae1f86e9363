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

# Build the full size, or the reduced size of config.mk that make pnr lays out
SIZE ?= full

# Limit of a RAM built from flops, as in mrs_ram_sp
FLOP_BITS_MAX := 4096

ORFS_DIRS := $(SYN_WORK)/%s/asap7/$(BLOCK)/base
RESULTS := $(subst %s,results,$(ORFS_DIRS))
REPORTS := $(subst %s,reports,$(ORFS_DIRS))
LOGS := $(subst %s,logs,$(ORFS_DIRS))

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk BLOCK=$(BLOCK) SIZE=$(SIZE) WORK_HOME=$(SYN_WORK)

# Keep the abc temporary folder short and give abc a terminal type, because
# abc can hang with a long TMPDIR or with TERM unset or dumb
export TMPDIR := $(SYN_WORK)/tmp
export TERM := $(if $(filter-out dumb,$(TERM)),$(TERM),xterm)

# Layout threads and the largest synthesized block laid out whole
PNR_CORES ?= $(shell nproc)
PNR_ORFS = $(ORFS) NUM_CORES=$(PNR_CORES)
PNR_CELLS_MAX := 40000

# Macro halo of syn/config.mk, read for the core size
MACRO_HALO := $(shell sed -n 's/^export MACRO_PLACE_HALO = //p' $(SYN_DIR)/config.mk)
PNR_STAGES := floorplan place cts grt route

# Detailed routing of a block with many macros takes 10 to 22 GB whatever its
# thread count (design chapter, section Router memory), so layouts that run
# side by side take their detailed routing one at a time, behind one lock
# file, with every core
PNR_ROUTE_LOCK ?= $(BUILD)/syn/pnr_route.lock
PNR_ROUTE_CORES ?= $(shell nproc)

.PHONY: synth synth-only timing pnr pnr-synth pnr-layout pnr-report pnr-all pnr-summary gate gate-top \
  gate-top-synth gate-top-flatten gate-top-test clean

synth: synth-only timing

# Take the stages of a target in their order under make -j as well
.NOTPARALLEL: synth gate-top

# Synthesize the block and check its memories
synth-only:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "synth: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(TMPDIR)
	@echo "synth: $(BLOCK), $(SIZE) size, work files in $(SYN_WORK)"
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
	@rm -f $(LOGS)/timing.log
	@$(ORFS) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl RUN_LOG_NAME_STEM=timing > /dev/null 2>&1 || \
	  echo "timing: openroad exited with an error"
	@grep -e '^timing:' -e 'ERROR' -e '^Error' $(LOGS)/timing.log
	@grep -q '^timing: .* met$$' $(LOGS)/timing.log

# Lay out the block at its reduced size and judge the routed result
pnr: pnr-synth pnr-layout pnr-report
pnr pnr-synth pnr-layout pnr-report: SIZE = reduced

# Synthesize at the layout size, then refuse a block too large to lay out
# whole. The old netlist is removed first, because it may be a full-size one.
pnr-synth:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "pnr: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(TMPDIR)
	@echo "pnr: $(BLOCK), $(SIZE) size, work files in $(SYN_WORK), $(PNR_CORES) threads"
	@$(PNR_ORFS) clean_synth > /dev/null
	@date +%s > $(SYN_WORK)/$(BLOCK)_pnr_start
	@start=$$(date +%s); \
	$(PNR_ORFS) synth > $(SYN_WORK)/$(BLOCK)_pnr_synth.log 2>&1 || \
	  { tail -n 20 $(SYN_WORK)/$(BLOCK)_pnr_synth.log; echo "pnr: $(BLOCK) synth failed"; exit 1; }; \
	echo "pnr: $(BLOCK) synth done in $$(( $$(date +%s) - start )) s"
	@$(PYTHON) $(SYN_DIR)/mem_check.py --max-bits $(FLOP_BITS_MAX) $(RESULTS)/mem.json
	@cells=$$(awk '/ cells$$/ { print $$1; exit }' $(REPORTS)/synth_stat.txt); \
	if [ -z "$$cells" ]; then echo "pnr: $(BLOCK) has no cell count in synth_stat.txt"; exit 1; fi; \
	echo "pnr: $(BLOCK) $$cells cells after synthesis"; \
	if [ "$$cells" -gt $(PNR_CELLS_MAX) ]; then \
	  echo "pnr: $(BLOCK) is above $(PNR_CELLS_MAX) cells, give it a reduced size in config.mk"; exit 1; \
	fi

# Blocks of a layout of the whole design. Units above the cell limit at their
# reduced size are laid out by submodule, and their own modules hold only
# instances and wiring. mrs_angle_spectra holds mrs_angle_pick.
PNR_BLOCKS := mrs_fft mrs_fft_bf mrs_fft_cmul mrs_reorder mrs_reset_sync mrs_host mrs_sequencer \
  mrs_sink_route mrs_cube_writer mrs_doppler_reader mrs_nci_lane mrs_nci_map mrs_cfar mrs_peak \
  mrs_ingest_input mrs_ingest_front mrs_ingest_blank mrs_ingest_lanes mrs_ingest_buffer mrs_ingest_read \
  mrs_ingest_jobs mrs_ingest_events \
  mrs_angle_tables mrs_angle_pass mrs_angle_records mrs_angle_request mrs_angle_intake mrs_angle_issue \
  mrs_angle_spectra

# Layouts side by side, each with PNR_CORES threads until detailed routing
PNR_JOBS ?= 1
PNR_ALL_DIR := $(BUILD)/pnr

# Lay out every block, go on past a failure, then judge them all
pnr-all:
	@rm -rf $(PNR_ALL_DIR)
	@mkdir -p $(PNR_ALL_DIR) $(TMPDIR)
	@echo "pnr: $(words $(PNR_BLOCKS)) blocks, $(PNR_JOBS) at a time, logs in $(PNR_ALL_DIR)"
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-block-,$(PNR_BLOCKS)) || true
	@$(MAKE) --no-print-directory pnr-summary

# Run one block's layout and keep its exit status and wall time
pnr-block-%:
	@start=$$(date +%s); \
	set +e; \
	$(MAKE) --no-print-directory pnr BLOCK=$* 2>&1 | sed -u 's/^/[$*] /' | tee $(PNR_ALL_DIR)/$*.log; \
	status=$${PIPESTATUS[0]}; \
	echo "$$status $$(( $$(date +%s) - start ))" > $(PNR_ALL_DIR)/$*.status

# Fail on a failed or missing layout
pnr-summary:
	@echo "pnr: summary"
	@failed=0; \
	for block in $(PNR_BLOCKS); do \
	  if [ ! -f $(PNR_ALL_DIR)/$$block.status ]; then \
	    echo "pnr: $$block has no result"; failed=$$((failed + 1)); continue; \
	  fi; \
	  read -r status seconds < $(PNR_ALL_DIR)/$$block.status; \
	  if [ "$$status" = 0 ]; then \
	    echo "pnr: $$block passed in $$seconds s"; \
	  else \
	    echo "pnr: $$block FAILED in $$seconds s, log in $(PNR_ALL_DIR)/$$block.log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "pnr: $$failed of $(words $(PNR_BLOCKS)) blocks failed"; exit 1; fi; \
	echo "pnr: all $(words $(PNR_BLOCKS)) blocks passed"

# Size the core of a block with macros from its macro rows, because the
# utilization rule counts macro area and leaves such a block a core several
# times larger than its macros and cells need
PNR_CELL_UTILIZATION ?= 30

# Repair hold to 50 ps rather than 20 in a block with macros. Its flops drive
# the fakeram inputs directly against their 50 ps hold time, and the routed
# parasitics moved the flops' clock up to 28 ps earlier against the macros'
# than the global-route estimate, which left the FFT at -4.9 ps, the cube
# writer at -12.5 ps and the Doppler reader at -1.3 ps of BC hold.
PNR_MACRO_HOLD_MARGIN := 50
PNR_CORE_FILE = $(SYN_WORK)/$(BLOCK)_pnr_core.mk

# Run floorplan, placement, CTS and routing, one logged stage at a time
pnr-layout: pnr-synth
	@rm -f $(PNR_CORE_FILE); \
	if grep -q fakeram $(REPORTS)/synth_stat.txt; then \
	  $(PYTHON) $(SYN_DIR)/core_area.py --stat $(REPORTS)/synth_stat.txt \
	    --lef-dir $(FLOW_HOME)/platforms/asap7/lef --halo $(MACRO_HALO) \
	    --utilization $(PNR_CELL_UTILIZATION) > $(PNR_CORE_FILE) || exit 1; \
	  echo "pnr: $(BLOCK) core from its macro rows, $$(tr '\n' ',' < $(PNR_CORE_FILE)) hold repaired to $(PNR_MACRO_HOLD_MARGIN) ps"; \
	else \
	  echo "pnr: $(BLOCK) has no macro, core from the utilization of syn/config.mk"; \
	fi
	@layout_start=$$(date +%s); \
	core_args=(); \
	if [ -f $(PNR_CORE_FILE) ]; then \
	  core_args=(CORE_UTILIZATION= "DIE_AREA=$$(sed -n 's/^DIE_AREA=//p' $(PNR_CORE_FILE))" \
	    "CORE_AREA=$$(sed -n 's/^CORE_AREA=//p' $(PNR_CORE_FILE))" HOLD_SLACK_MARGIN=$(PNR_MACRO_HOLD_MARGIN)); \
	fi; \
	for stage in $(PNR_STAGES); do \
	  start=$$(date +%s); \
	  echo "pnr: $(BLOCK) $$stage"; \
	  if [ $$stage = route ]; then \
	    mkdir -p $(dir $(PNR_ROUTE_LOCK)); \
	    stage_cmd=(flock $(PNR_ROUTE_LOCK) $(ORFS) NUM_CORES=$(PNR_ROUTE_CORES)); \
	  else \
	    stage_cmd=($(PNR_ORFS)); \
	  fi; \
	  "$${stage_cmd[@]}" "$${core_args[@]}" $$stage > $(SYN_WORK)/$(BLOCK)_pnr_$$stage.log 2>&1 || \
	    { tail -n 20 $(SYN_WORK)/$(BLOCK)_pnr_$$stage.log; \
	      echo "pnr: $(BLOCK) $$stage failed, log in $(SYN_WORK)/$(BLOCK)_pnr_$$stage.log"; exit 1; }; \
	  echo "pnr: $(BLOCK) $$stage done in $$(( $$(date +%s) - start )) s"; \
	done; \
	echo "pnr: $(BLOCK) layout done in $$(( $$(date +%s) - layout_start )) s"

# Extract, time both corners and count nets, violations and cells
pnr-report: pnr-layout
	@echo "pnr: $(BLOCK) report, files in $(REPORTS)"
	@rm -f $(LOGS)/pnr_report.log
	@$(PNR_ORFS) run RUN_SCRIPT=$(SYN_DIR)/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  > /dev/null 2>&1 || echo "pnr: openroad exited with an error"
	@grep -e '^pnr:' -e 'ERROR' -e '^Error' $(LOGS)/pnr_report.log || true
	@$(PYTHON) $(SYN_DIR)/pnr_check.py --block $(BLOCK) --start-file $(SYN_WORK)/$(BLOCK)_pnr_start \
	  $(LOGS)/pnr_report.log

# Simulate the routed netlist, or the synthesized one, from X through reset
GATE_WORK := $(BUILD)/gate/$(BLOCK)
GATE_NETLIST ?=
CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(addprefix $(CELL_MODEL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
MACRO_MODELS := $(wildcard $(SYN_DIR)/models/fakeram7_*.sv)
GATE_RULES := $(ROOT)/doc/design.rst

# Clock and reset ports of the gate run, none for a block without flops
ifeq ($(BLOCK),mrs_reset_sync)
GATE_RESET ?= rst_n_in
else ifeq ($(BLOCK),mrs_sink_route)
GATE_CLOCK ?= none
GATE_RESET ?= none
endif
GATE_CLOCK ?= clk
GATE_RESET ?= rst_n
OPENROAD ?= openroad

# Keep the temporary files of a gate run in its own build folder, because
# SYN_WORK may name the results of another run that must not be written
gate: export TMPDIR := $(GATE_WORK)/tmp

gate:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "gate: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(TMPDIR)
	@$(PYTHON) $(SYN_DIR)/gate_sim.py --top $(BLOCK) --work $(GATE_WORK) --rules $(GATE_RULES) \
	  $(if $(GATE_NETLIST),--netlist $(GATE_NETLIST),--results $(RESULTS)) \
	  --cell-models $(CELL_MODELS) --macro-models $(MACRO_MODELS) --openroad $(OPENROAD) \
	  --clock $(GATE_CLOCK) --reset $(GATE_RESET)

# Synthesize mrs_top at reduced sizes and run the 256-point range acceptance
# frame on its netlist in Verilator. The full-size netlist of about 900,000
# cells is too large to build and run in Verilator on a 24 GB machine.
GATE_TOP_WORK := $(BUILD)/gate_top
# The range frame needs 256-point pipelines and nothing else at size. The
# ingest keeps 4 of its 16 lanes and the angle unit 8-point azimuth, the
# fewest each takes, to shorten the Verilator build of the netlist.
GATE_TOP_PARAMS ?= FftLogMaxSize 8 AngleLogMaxAzimuth 3 IngestNumLanes 4
GATE_TOP_NETLIST ?= $(GATE_TOP_WORK)/syn/results/asap7/mrs_top/base/1_2_yosys.v
GATE_TOP_GROUP ?= accept

# Threads of the Verilator build
GATE_TOP_THREADS ?= 2

# Netlist with every cell replaced by its liberty function. The ASAP7 Verilog
# models are not used, because a Verilator build of the netlist with their
# UDP flops is still translating after 56 minutes.
GATE_TOP_FLAT := $(GATE_TOP_WORK)/flat/mrs_top.v
CELL_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIBS = $(addprefix $(CELL_LIB_DIR)/,asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz)
YOSYS ?= yosys

gate-top: gate-top-synth gate-top-test

gate-top-synth:
	@echo "gate-top: mrs_top with $(GATE_TOP_PARAMS), work files in $(GATE_TOP_WORK)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile synth-only BLOCK=mrs_top \
	  SYN_WORK=$(GATE_TOP_WORK)/syn VERILOG_TOP_PARAMS="$(GATE_TOP_PARAMS)" NUM_CORES=1 ABC_AREA=1; \
	echo "gate-top: synthesis done in $$(( $$(date +%s) - start )) s"

# Flatten the netlist unless the flat copy is newer than it and the script.
# The name of the netlist is kept beside the copy, because GATE_TOP_NETLIST
# may name another netlist between runs.
gate-top-flatten:
	@if [ ! -f $(GATE_TOP_NETLIST) ]; then echo "gate-top: no netlist $(GATE_TOP_NETLIST), run make gate-top-synth first"; exit 1; fi
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "gate-top: FLOW_HOME is not set"; exit 1; fi
	@mkdir -p $(dir $(GATE_TOP_FLAT))
	@if [ $(GATE_TOP_FLAT) -nt $(GATE_TOP_NETLIST) ] && [ $(GATE_TOP_FLAT) -nt $(SYN_DIR)/flatten_cells.tcl ] && \
	  [ "$$(cat $(GATE_TOP_FLAT).source 2>/dev/null)" = "$(abspath $(GATE_TOP_NETLIST))" ]; then \
	  echo "gate-top: $(GATE_TOP_FLAT) is up to date"; exit 0; \
	fi; \
	rm -f $(GATE_TOP_FLAT) $(GATE_TOP_FLAT).source; \
	echo "gate-top: flattening the cells of $(GATE_TOP_NETLIST) into $(GATE_TOP_FLAT)"; \
	start=$$(date +%s); \
	GATE_CELL_LIBS="$(CELL_LIBS)" GATE_MACRO_MODELS="$(MACRO_MODELS)" GATE_NETLIST=$(GATE_TOP_NETLIST) \
	  GATE_TOP=mrs_top GATE_FLAT_NETLIST=$(GATE_TOP_FLAT) \
	  $(YOSYS) -q -l $(GATE_TOP_FLAT).log -c $(SYN_DIR)/flatten_cells.tcl > /dev/null || \
	  { rm -f $(GATE_TOP_FLAT); tail -n 20 $(GATE_TOP_FLAT).log; \
	    echo "gate-top: flattening failed, log in $(GATE_TOP_FLAT).log"; exit 1; }; \
	echo "$(abspath $(GATE_TOP_NETLIST))" > $(GATE_TOP_FLAT).source; \
	peak=$$(sed -n 's/.*MEM: \([0-9.]*\) MB peak.*/\1/p' $(GATE_TOP_FLAT).log | tail -n 1); \
	echo "gate-top: flattened in $$(( $$(date +%s) - start )) s, $${peak:-unknown} MB peak, $$(awk '/ cells$$/ { print $$1; exit }' $(GATE_TOP_FLAT).stat) gates and macros"

# Size the testbench and its model as the netlist, from the three pairs of
# GATE_TOP_PARAMS in their order
ifneq ($(word 1,$(GATE_TOP_PARAMS)) $(word 3,$(GATE_TOP_PARAMS)) $(word 5,$(GATE_TOP_PARAMS)),FftLogMaxSize AngleLogMaxAzimuth IngestNumLanes)
$(error GATE_TOP_PARAMS must set FftLogMaxSize, AngleLogMaxAzimuth and IngestNumLanes in this order)
endif
GATE_TOP_SIZES := FFT_LOG_MAX_SIZE=$(word 2,$(GATE_TOP_PARAMS)) \
  ANGLE_LOG_MAX_AZIMUTH=$(word 4,$(GATE_TOP_PARAMS)) INGEST_NUM_LANES=$(word 6,$(GATE_TOP_PARAMS))

gate-top-test: gate-top-flatten
	@echo "gate-top: $(GATE_TOP_GROUP) on $(GATE_TOP_FLAT), $(GATE_TOP_SIZES), $(GATE_TOP_THREADS) build threads"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(ROOT)/dv/tb/top/Makefile $(GATE_TOP_GROUP) \
	  TOP_NETLIST=$(GATE_TOP_FLAT) BUILD_DIR=$(GATE_TOP_WORK)/tb BUILD_THREADS=$(GATE_TOP_THREADS) \
	  $(GATE_TOP_SIZES); \
	echo "gate-top: test done in $$(( $$(date +%s) - start )) s"
	@results=$(GATE_TOP_WORK)/tb/results_$(GATE_TOP_GROUP).xml; \
	if grep -q '<testcase' $$results && ! grep -q -e '<failure' -e '<error' $$results; then \
	  echo "gate-top: $(GATE_TOP_GROUP) passed on the netlist"; \
	else echo "gate-top: $(GATE_TOP_GROUP) FAIL, see $$results"; exit 1; fi

clean:
	rm -rf $(SYN_WORK)
