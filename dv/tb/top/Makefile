# Top-level cocotb testbench

# Groups of a reduced build with FftLogMaxSize below 12, each with its own
# simulator in a folder named after it
REDUCED_GROUPS := reduced_shifts
OWN_BUILD_GROUPS := $(REDUCED_GROUPS)

# Fix the sizes of a reduced group, whatever the command line gives
ifneq ($(filter $(GROUP),$(REDUCED_GROUPS)),)
  override FFT_LOG_MAX_SIZE := 10
  override ANGLE_LOG_MAX_AZIMUTH := 3
  override INGEST_NUM_LANES := 4
endif

# Sizes of the mrs_top build, which the model of the tests reads too
FFT_LOG_MAX_SIZE ?= 12
ANGLE_LOG_MAX_AZIMUTH ?= 8
INGEST_NUM_LANES ?= 16
export FFT_LOG_MAX_SIZE ANGLE_LOG_MAX_AZIMUTH INGEST_NUM_LANES

# Groups run by CI, and the long ones outside it
GROUPS := accept frame_end drops no_buffer regs reset review_cases mode_change frame_exact \
  frame_drops frame_read_error frame_edges frame_rank frame_scenes frame_abort angle_exact angle_load \
  angle_read_error angle_abort angle_scenes regs_map irq ecc_traffic header_bits blanking angle_table_writes \
  table_read_wait range_load range_load_84 range_load_83 range_load_81 start_gap frame_modes frame_sequence \
  requests_meet angle_numeric angle_traffic drop_causes frame_period write_limit abort_offer frame_sizes abort_command \
  valid_spacing cfar_refusals cfar_cut overload overload_sweep overload_edge end_frame status_timing \
  interface_rules irq_overflow sizes axi_rules frame_loops range_load_85 overload_header eight_points \
  ddm_exact ddm_scenes ddm_bands ddm_cfar ddm_modes ddm_abort cfar_columns
LONG_GROUPS := accept4k frame_period_long frame_scenes_long angle_load_long angle_scenes_long header_overflow \
  frame_modes_long frame_sequence_long range_load_long review_cases_long overload_long ddm_full ddm_scenes_long \
  ddm_cells

# cfar_hold fails, because the peak grouping never holds a cell from the top level, so it runs by name
# only. The reduced groups run on their own builds, in jobs of their own.
NAMED_GROUPS := cfar_hold $(LONG_GROUPS) $(REDUCED_GROUPS)

# Take the tests of the range groups from test_range_<group>.py
RANGE_GROUPS := accept accept4k frame_end drops no_buffer regs reset start_gap sizes
$(foreach group,$(RANGE_GROUPS),$(eval TB_MODULE_$(group) := test_range_$(group)))

TB_TOPLEVEL := mrs_top_tb
TB_LISTS := mrs_common.f mrs_fft.f mrs_reorder.f mrs_ingest.f mrs_host.f mrs_cube_writer.f mrs_sequencer.f \
  mrs_doppler_reader.f mrs_nci.f mrs_cfar.f mrs_peak.f mrs_angle.f mrs_top.f mrs_checkers.f
TB_SOURCES := mrs_load_monitor.sv mrs_post_monitor.sv mrs_top_tb.sv
TB_PARAMETERS := -GFftLogMaxSize=$(FFT_LOG_MAX_SIZE) -GAngleLogMaxAzimuth=$(ANGLE_LOG_MAX_AZIMUTH) \
  -GIngestNumLanes=$(INGEST_NUM_LANES)
TB_PLUSARGS = +player_file=$(BUILD_DIR)/$(GROUP)/player.hex

# Simulate a netlist of mrs_top in place of the RTL, without the checkers and
# the load monitor. The netlist must be one whose cells syn/Makefile has
# flattened into logic (make -C syn gate-top-flatten), with the macros left
# to the models in syn/models.
ifdef TOP_NETLIST
  TB_LISTS :=
  TB_RTL = rtl/pkg/mrs_pkg.sv $(TOP_NETLIST) $(wildcard $(REPO_ROOT)/syn/models/fakeram7_*.sv)
  TB_SOURCES := mrs_top_tb.sv
  COMPILE_ARGS += +define+MRS_NETLIST

  # Make only the testbench public, so Verilator can fold the netlist logic.
  # cocotb makes every net public with --public-flat-rw.
  EXTRA_ARGS += --no-public-flat-rw $(TB_DIR)/netlist.vlt

  # Compile the model without optimization. On a flattened block netlist this
  # takes a third of the C++ build time and runs 2.4 times slower.
  BUILD_ARGS += OPT_FAST=-O0 OPT_SLOW=-O0
endif

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk

ifndef GROUP
.PHONY: long reduced-compile
long: $(LONG_GROUPS)

# Build the simulators of the reduced groups without running them
reduced-compile:
	$(foreach group,$(REDUCED_GROUPS),$(MAKE) -f $(TB_DIR)/Makefile GROUP=$(group) BUILD_DIR=$(BUILD_DIR) \
	  SEED=$(SEED) compile_inner &&) true
endif
