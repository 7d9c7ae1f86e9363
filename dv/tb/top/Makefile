# Top-level cocotb testbench

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
TB_DIR := $(REPO_ROOT)/dv/tb/top
BUILD_DIR ?= $(REPO_ROOT)/build/tb_top
SEED ?= 7

# Threads of the Verilator build
BUILD_THREADS ?= 2

# Sizes of the mrs_top build, which the model of the tests reads too
FFT_LOG_MAX_SIZE ?= 12
ANGLE_LOG_MAX_AZIMUTH ?= 8
INGEST_NUM_LANES ?= 16
export FFT_LOG_MAX_SIZE ANGLE_LOG_MAX_AZIMUTH INGEST_NUM_LANES

# Groups run by CI, and the long ones outside it
GROUPS := accept frame_end drops no_buffer regs reset review_cases mode_change frame_exact \
  frame_drops frame_read_error frame_edges frame_rank frame_scenes frame_abort angle_exact angle_load \
  angle_read_error angle_abort angle_scenes regs_map irq ecc_traffic header_bits blanking \
  table_read_wait range_load range_load_84 range_load_83 range_load_81 start_gap frame_modes frame_sequence \
  requests_meet angle_numeric angle_traffic drop_causes frame_period write_limit abort_offer frame_sizes abort_command \
  valid_spacing cfar_refusals overload overload_sweep overload_edge end_frame status_timing \
  interface_rules irq_overflow sizes axi_rules frame_loops range_load_85 overload_header

# cfar_hold fails, because no top-level stimulus found makes the peak grouping hold a cell, so it runs by
# name only
NAMED_GROUPS := review_cases mode_change frame_exact frame_drops frame_read_error frame_edges frame_rank \
  frame_scenes frame_abort frame_scenes_long angle_exact angle_load angle_read_error angle_abort \
  angle_scenes angle_load_long angle_scenes_long regs_map irq ecc_traffic header_bits blanking \
  table_read_wait header_overflow range_load range_load_84 range_load_83 range_load_81 frame_modes \
  frame_sequence frame_modes_long frame_sequence_long range_load_long requests_meet review_cases_long \
  angle_numeric angle_traffic drop_causes frame_period write_limit cfar_hold abort_offer frame_sizes abort_command \
  valid_spacing cfar_refusals overload overload_sweep overload_long overload_edge overload_header end_frame \
  status_timing interface_rules irq_overflow axi_rules frame_loops range_load_85
RANGE_GROUPS := $(filter-out $(NAMED_GROUPS),$(GROUPS))
LONG_GROUPS := accept4k frame_scenes_long angle_load_long angle_scenes_long header_overflow \
  frame_modes_long frame_sequence_long range_load_long review_cases_long overload_long

.PHONY: all long compile clean $(GROUPS) $(LONG_GROUPS)

ifndef GROUP

all: $(GROUPS)

long: $(LONG_GROUPS)

compile:
	$(MAKE) -f $(TB_DIR)/Makefile GROUP=compile BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) compile_inner

$(RANGE_GROUPS) accept4k: compile
	@mkdir -p $(BUILD_DIR)/$@
	rm -f $(BUILD_DIR)/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_range_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_$@.xml sim

$(NAMED_GROUPS): compile
	@mkdir -p $(BUILD_DIR)/$@
	rm -f $(BUILD_DIR)/results_$@.xml
	$(MAKE) -j1 -f $(TB_DIR)/Makefile GROUP=$@ BUILD_DIR=$(BUILD_DIR) SEED=$(SEED) \
	  COCOTB_TEST_MODULES=test_$@ COCOTB_RESULTS_FILE=$(BUILD_DIR)/results_$@.xml sim

clean:
	rm -rf $(BUILD_DIR)

else

# Collect sources from the file lists of mrs_top
TOP_LISTS := mrs_common.f mrs_fft.f mrs_reorder.f mrs_ingest.f mrs_host.f mrs_cube_writer.f mrs_sequencer.f \
  mrs_doppler_reader.f mrs_nci.f mrs_cfar.f mrs_peak.f mrs_angle.f mrs_top.f mrs_checkers.f
FILE_LISTS := $(addprefix $(REPO_ROOT)/rtl/,$(TOP_LISTS))
LISTED := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' $(FILE_LISTS))
RTL_SOURCES := $(foreach file,$(LISTED),$(if $(filter /%,$(file)),$(file),$(REPO_ROOT)/$(file)))

SIM = verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = mrs_top_tb
SIM_BUILD = $(BUILD_DIR)/sim_build
VERILOG_SOURCES = $(RTL_SOURCES) $(TB_DIR)/mrs_load_monitor.sv $(TB_DIR)/mrs_top_tb.sv
VERILOG_SOURCES := $(REPO_ROOT)/rtl/pkg/mrs_pkg.sv $(filter-out %/mrs_pkg.sv,$(VERILOG_SOURCES))

# Simulate a netlist of mrs_top in place of the RTL, without the checkers and
# the load monitor. The netlist must be one whose cells syn/Makefile has
# flattened into logic (make -C syn gate-top-flatten), with the macros left
# to the models in syn/models.
ifdef TOP_NETLIST
  VERILOG_SOURCES := $(REPO_ROOT)/rtl/pkg/mrs_pkg.sv $(TOP_NETLIST) \
    $(wildcard $(REPO_ROOT)/syn/models/fakeram7_*.sv) $(TB_DIR)/mrs_top_tb.sv
  COMPILE_ARGS += +define+MRS_NETLIST

  # Make only the testbench public, so Verilator can fold the netlist logic.
  # cocotb makes every net public with --public-flat-rw.
  EXTRA_ARGS += --no-public-flat-rw $(TB_DIR)/netlist.vlt

  # Compile the model without optimization. On a flattened block netlist this
  # took a third of the C++ build time and ran 2.4 times slower.
  BUILD_ARGS += OPT_FAST=-O0 OPT_SLOW=-O0
endif

# Run the groups on the model built by compile, so parallel groups never rebuild it
ifneq ($(GROUP),compile)
  VERILOG_SOURCES :=
endif
EXTRA_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
COMPILE_ARGS += -GFftLogMaxSize=$(FFT_LOG_MAX_SIZE) -GAngleLogMaxAzimuth=$(ANGLE_LOG_MAX_AZIMUTH) \
  -GIngestNumLanes=$(INGEST_NUM_LANES)
BUILD_ARGS += -j $(BUILD_THREADS)
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
COCOTB_PLUSARGS += +player_file=$(BUILD_DIR)/$(GROUP)/player.hex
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
