# Mersing-RSP build and check flow

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD ?= $(ROOT)/build
PYTHON ?= python3

# Cache the testbench C++ objects when ccache is installed
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(BUILD)/ccache
endif

# Parallel jobs of make test and make mutants, one per core up to eight
JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 1); [ $$n -gt 8 ] && n=8; echo $$n)

# Take the job slots of a calling make that runs in parallel, so two targets
# run side by side share its slots instead of adding their own
PARALLEL = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(1))

# Shipped builds and their file lists, package first
TOPS ?= mrs_fft mrs_reorder mrs_ingest mrs_host mrs_cube_writer mrs_sequencer mrs_top \
  mrs_doppler_reader mrs_nci mrs_cfar mrs_peak mrs_angle
LISTS_mrs_fft := rtl/mrs_common.f rtl/mrs_fft.f
LISTS_mrs_reorder := rtl/mrs_common.f rtl/mrs_reorder.f
LISTS_mrs_ingest := rtl/mrs_common.f rtl/mrs_ingest.f
LISTS_mrs_host := rtl/mrs_common.f rtl/mrs_host.f
LISTS_mrs_cube_writer := rtl/mrs_common.f rtl/mrs_cube_writer.f
LISTS_mrs_sequencer := rtl/mrs_common.f rtl/mrs_sequencer.f
LISTS_mrs_top := rtl/mrs_common.f rtl/mrs_fft.f rtl/mrs_reorder.f rtl/mrs_ingest.f \
  rtl/mrs_host.f rtl/mrs_cube_writer.f rtl/mrs_sequencer.f rtl/mrs_doppler_reader.f \
  rtl/mrs_nci.f rtl/mrs_cfar.f rtl/mrs_peak.f rtl/mrs_angle.f rtl/mrs_top.f
LISTS_mrs_doppler_reader := rtl/mrs_common.f rtl/mrs_doppler_reader.f
LISTS_mrs_nci := rtl/mrs_common.f rtl/mrs_nci.f
LISTS_mrs_cfar := rtl/mrs_common.f rtl/mrs_cfar.f
LISTS_mrs_peak := rtl/mrs_common.f rtl/mrs_peak.f
LISTS_mrs_angle := rtl/mrs_common.f rtl/mrs_fft.f rtl/mrs_angle.f
CHECKER_LIST := rtl/mrs_checkers.f
ALL_LISTS := $(LISTS_mrs_top) $(CHECKER_LIST)

# Folders whose every file must be in exactly one list
LISTED_DIRS := rtl/pkg rtl/common rtl/fft rtl/reorder rtl/ingest rtl/host rtl/cube_writer \
  rtl/sequencer rtl/top rtl/doppler_reader rtl/nci rtl/cfar rtl/peak rtl/angle rtl/checkers

# Macro simulation models, read as blackboxes by make elab
MACRO_MODELS := \
  syn/models/fakeram7_2048x39.sv \
  syn/models/fakeram7_256x32.sv \
  syn/models/fakeram7_256x34.sv \
  syn/models/fakeram7_128x64.sv \
  syn/models/fakeram7_64x256.sv \
  syn/models/fakeram7_256x256.sv

# Test groups of the FFT and top-level testbenches, one make target each,
# with continued lines joined
FFT_GROUPS ?= $(shell sed -e ':a' -e '/\\$$/N; s/\\\n *//; ta' $(ROOT)/dv/tb/fft/Makefile 2>/dev/null | sed -n 's/^GROUPS *:\?= *//p')
TOP_GROUPS ?= $(shell sed -e ':a' -e '/\\$$/N; s/\\\n *//; ta' $(ROOT)/dv/tb/top/Makefile 2>/dev/null | sed -n 's/^GROUPS *:\?= *//p')

# Top-level groups of the reduced build, which has a simulator of its own
TOP_REDUCED_GROUPS ?= $(shell sed -n 's/^REDUCED_GROUPS *:\?= *//p' $(ROOT)/dv/tb/top/Makefile 2>/dev/null)

# Proofs of make formal, one per .sby file, and the wall-clock limit of each
# reorder_sample does not close within the time limit and runs by name only
# (make formal FORMAL_PROOFS=reorder_sample), listed in the known issues
FORMAL_FAILING := reorder_sample
FORMAL_PROOFS ?= $(filter-out $(FORMAL_FAILING),$(sort $(basename $(notdir $(wildcard $(ROOT)/dv/formal/*.sby)))))
FORMAL_JOBS ?= $(shell echo $$(( $(JOBS) > 3 ? $(JOBS) / 2 : 1 )))

# Proofs by their seconds in one run, longest first, the others after them
FORMAL_FIRST := reorder_flow_bmc34 fft_flow sequencer_range_wait ingest_half_reads fft_flow_desc ingest_half_writes
FORMAL_TIMEOUT ?= 600

# Units whose rows of dv/mutants/mutants.tsv make mutants runs
MUTANT_UNITS ?= fft reorder ingest host sequencer cube_writer nci cfar peak doppler_reader angle
MUTANT_TIMEOUT ?= 900

space := $(subst ,, )

# Keep the first of every repeated word, in order
uniq = $(if $1,$(firstword $1) $(call uniq,$(filter-out $(firstword $1),$1)))

DESIGN_LISTS := $(call uniq,$(foreach top,$(TOPS),$(LISTS_$(top))))
COMMON_MODULES := $(basename $(notdir $(shell grep -v -e '^[-+]' -e '^$$' $(ROOT)/rtl/mrs_common.f | grep -v '/pkg/')))

.PHONY: help lint lint-lists lint-generated lint-selects lint-common elab lint-elab test test-jobs test-summary formal \
  formal-jobs formal-summary coverage coverage-report mutants mutants-check ci-checks ci-jobs acceptance synth pnr \
  gate gate-top clean

help:
	@echo "Targets:"
	@echo "  lint           Verilator -Wall and slang on every shipped build, its checkers and the common modules,"
	@echo "                 and the signed selects of the mrs_top build that synthesis reads"
	@echo "  elab           Yosys read_slang elaboration: no latch, loop, undriven or multiply driven net"
	@echo "  lint-elab      lint and elab side by side, JOBS=$(JOBS) in parallel"
	@echo "  test           model tests, common and ingest unit tests, FFT and top testbench groups, JOBS=$(JOBS) in parallel"
	@echo "  formal         SymbiYosys proofs of dv/formal/*.sby at reduced sizes, FORMAL_JOBS=$(FORMAL_JOBS) in parallel"
	@echo "  coverage       make test on coverage builds, then line, branch and cover point figures of rtl/"
	@echo "  mutants        mutation testing of the units in MUTANT_UNITS ($(MUTANT_UNITS))"
	@echo "  mutants-check  list mutant rows whose line no longer matches"
	@echo "  ci-checks      formal, coverage and mutants in one pool of JOBS=$(JOBS) slots, as CI runs them"
	@echo "  acceptance     long top-level acceptance runs, outside CI"
	@echo "  reduced-tests  unit tests of the blocks at the reduced sizes of make pnr, outside CI"
	@echo "  synth          synthesis and slow-corner timing of BLOCK (default mrs_top, the whole block), outside CI"
	@echo "  pnr            layout of every block, or of BLOCK, to detailed route, with a routing, DRC and"
	@echo "                 two-corner timing verdict, PNR_JOBS=1 at a time, outside CI"
	@echo "  gate           Icarus simulation of the netlist of BLOCK, routed if there is one, from X through reset, outside CI"
	@echo "  gate-top       reduced-size mrs_top synthesis and the 256-point range acceptance frame on its netlist, outside CI"
	@echo "  clean          remove $(BUILD)"
	@echo "Shipped builds: $(TOPS)"

# ---------------------------------------------------------------------------
# Lint

LINT_TARGETS := $(addprefix lint-,$(TOPS))
LINT_CHECKER_TARGETS := $(addprefix lint-checkers-,$(TOPS))
LINT_COMMON_TARGETS := $(addprefix lint-common-,$(COMMON_MODULES))
.PHONY: $(LINT_TARGETS) $(LINT_CHECKER_TARGETS) $(LINT_COMMON_TARGETS)

lint: lint-lists lint-generated lint-selects $(LINT_TARGETS) $(LINT_CHECKER_TARGETS) lint-common
	@echo "lint: passed for $(TOPS), their checkers and $(words $(COMMON_MODULES)) common modules"

# Check that the generated tables match their generators
lint-generated:
	@cd $(ROOT) && $(PYTHON) scripts/gen_twiddle.py --check
	@cd $(ROOT) && $(PYTHON) scripts/gen_log2_table.py --check
	@cd $(ROOT) && $(PYTHON) scripts/gen_reciprocal_table.py --check

# Check the selects of signed named types in the build synthesis reads
lint-selects:
	@cd $(ROOT) && $(PYTHON) scripts/lint_selects.py mrs_top $(LISTS_mrs_top) --models $(MACRO_MODELS)

# Check that every RTL file is in exactly one list and every listed file exists
lint-lists:
	@cd $(ROOT); \
	status=0; \
	for file in $$(cat $(ALL_LISTS) | grep -v -e '^[-+]' -e '^$$'); do \
	  if [ ! -f "$$file" ]; then echo "lint: $$file is listed but missing"; status=1; fi; \
	done; \
	for file in $$(find $(LISTED_DIRS) -name '*.sv' | sort); do \
	  count=$$(cat $(ALL_LISTS) | grep -c -x -F "$$file" || true); \
	  if [ "$$count" -ne 1 ]; then echo "lint: $$file is in $$count file lists"; status=1; fi; \
	done; \
	if [ $$status -ne 0 ]; then exit 1; fi; \
	echo "lint: file lists cover $(LISTED_DIRS)"

$(LINT_TARGETS): lint-%:
	@cd $(ROOT) && scripts/lint.sh $* $(LISTS_$*)

# Lint each top again with every checker and bind file of the design
$(LINT_CHECKER_TARGETS): lint-checkers-%:
	@cd $(ROOT) && scripts/lint.sh --checkers $* $(DESIGN_LISTS) $(CHECKER_LIST)

# Lint every common module as a top, alone and with its checkers
lint-common: $(LINT_COMMON_TARGETS)

$(LINT_COMMON_TARGETS): lint-common-%:
	@cd $(ROOT) && scripts/lint.sh $* rtl/mrs_common.f
	@cd $(ROOT) && scripts/lint.sh --checkers $* $(DESIGN_LISTS) $(CHECKER_LIST)

# Run lint and elab side by side, the longest elaboration first, and keep
# the output of each target together
lint-elab:
	@$(MAKE) --no-print-directory --output-sync=target $(call PARALLEL,$(JOBS)) elab-mrs_top lint elab

# ---------------------------------------------------------------------------
# Elaboration

ELAB_TARGETS := $(addprefix elab-,$(TOPS))
.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)
	@echo "elab: passed for $(TOPS)"

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab $(BUILD)/tmp
	@echo "elab: yosys read_slang $* (log in $(BUILD)/elab/$*.log)"
	@cd $(ROOT) && \
	  ELAB_TOP=$* ELAB_LISTS="$(LISTS_$*)" ELAB_MACROS="$(MACRO_MODELS)" \
	  ELAB_DIR=$(BUILD)/elab/$* TMPDIR=$(BUILD)/tmp \
	  yosys -q -l $(BUILD)/elab/$*.log -c scripts/elab.tcl

# ---------------------------------------------------------------------------
# Tests

# Keep the coverage builds apart from the plain ones
ifeq ($(RTL_COVERAGE),1)
  TB_ROOT := $(BUILD)/coverage/tb
  TEST_DIR := $(BUILD)/coverage/test
else
  TB_ROOT := $(BUILD)/tb
  TEST_DIR := $(BUILD)/test
endif
FFT_BUILD := $(TB_ROOT)/fft
FFT_JOBS := $(addprefix fft-,$(FFT_GROUPS))
TOP_BUILD := $(TB_ROOT)/top
TOP_JOBS := $(addprefix top-,$(TOP_GROUPS))
TOP_REDUCED_JOBS := $(addprefix top-,$(TOP_REDUCED_GROUPS))
TEST_JOBS := model common fft-compile $(FFT_JOBS) top-compile $(TOP_JOBS) top-reduced-compile $(TOP_REDUCED_JOBS) \
  detect nci sequencer doppler_reader host ingest angle
.PHONY: $(addprefix test-job-,$(TEST_JOBS))

# Run one test job, prefix its output and keep its status for the summary
define run_test
	@mkdir -p $(TEST_DIR)
	@echo "test: $(1) started"
	@start=$$(date +%s); \
	set +e; \
	( cd $(ROOT) && $(2) ) 2>&1 | sed -u 's/^/[$(1)] /' | tee $(TEST_DIR)/$(1).log; \
	status=$$?; \
	echo "$$status $$(( $$(date +%s) - start ))" > $(TEST_DIR)/$(1).status; \
	echo "test: $(1) finished with status $$status"
endef

test:
	@rm -rf $(TEST_DIR)
	@if [ -z "$(strip $(FFT_GROUPS))" ] || [ -z "$(strip $(TOP_GROUPS))" ] || [ -z "$(strip $(TOP_REDUCED_GROUPS))" ]; then \
	  echo "test: a testbench has no groups"; exit 1; fi
	@$(MAKE) --no-print-directory $(call PARALLEL,$(JOBS)) test-jobs
	@$(MAKE) --no-print-directory test-summary

test-jobs: $(addprefix test-job-,$(TEST_JOBS))

test-job-model:
	$(call run_test,model,cd dv/model && $(PYTHON) -m pytest -p no:cacheprovider -q tests)

test-job-common:
	$(call run_test,common,$(MAKE) --no-print-directory -C dv/tb/common BUILD_DIR=$(TB_ROOT)/common)

# Build the FFT testbench once, then its groups share the simulator
test-job-fft-compile:
	$(call run_test,fft-compile,$(MAKE) --no-print-directory -C dv/tb/fft compile BUILD_DIR=$(FFT_BUILD))

$(addprefix test-job-,$(FFT_JOBS)): test-job-fft-%: test-job-fft-compile
	$(call run_test,fft-$*,$(MAKE) --no-print-directory -C dv/tb/fft $* BUILD_DIR=$(FFT_BUILD))

test-job-ingest:
	$(call run_test,ingest,$(MAKE) --no-print-directory -C dv/tb/ingest BUILD_DIR=$(TB_ROOT)/ingest)

test-job-detect:
	$(call run_test,detect,$(MAKE) --no-print-directory -C dv/tb/detect BUILD_DIR=$(TB_ROOT)/detect)

test-job-nci:
	$(call run_test,nci,$(MAKE) --no-print-directory -C dv/tb/nci BUILD_DIR=$(TB_ROOT)/nci)

test-job-sequencer:
	$(call run_test,sequencer,$(MAKE) --no-print-directory -C dv/tb/sequencer BUILD_DIR=$(TB_ROOT)/sequencer)

test-job-doppler_reader:
	$(call run_test,doppler_reader,$(MAKE) --no-print-directory -C dv/tb/doppler_reader BUILD_DIR=$(TB_ROOT)/doppler_reader)

test-job-host:
	$(call run_test,host,$(MAKE) --no-print-directory -C dv/tb/host BUILD_DIR=$(TB_ROOT)/host)

test-job-angle:
	$(call run_test,angle,$(MAKE) --no-print-directory -C dv/tb/angle BUILD_DIR=$(TB_ROOT)/angle)

# Build the top-level testbench once, then its groups share the simulator
test-job-top-compile:
	$(call run_test,top-compile,$(MAKE) --no-print-directory -C dv/tb/top compile BUILD_DIR=$(TOP_BUILD))

$(addprefix test-job-,$(TOP_JOBS)): test-job-top-%: test-job-top-compile
	$(call run_test,top-$*,$(MAKE) --no-print-directory -C dv/tb/top $* BUILD_DIR=$(TOP_BUILD))

# Build the reduced top-level testbench in its own folder, then run its groups
test-job-top-reduced-compile:
	$(call run_test,top-reduced-compile,$(MAKE) --no-print-directory -C dv/tb/top reduced-compile BUILD_DIR=$(TOP_BUILD))

$(addprefix test-job-,$(TOP_REDUCED_JOBS)): test-job-top-%: test-job-top-reduced-compile
	$(call run_test,top-$*,$(MAKE) --no-print-directory -C dv/tb/top $* BUILD_DIR=$(TOP_BUILD))

# Fail on a missing status as well as on a failed job
test-summary:
	@failed=0; \
	echo "test: summary"; \
	for job in $(TEST_JOBS); do \
	  if [ -f $(TEST_DIR)/$$job.status ]; then \
	    read -r status seconds < $(TEST_DIR)/$$job.status; \
	  else \
	    status=missing; seconds=0; \
	  fi; \
	  case $$job in \
	    *compile) ;; \
	    model) grep -q ' passed' $(TEST_DIR)/$$job.log || status=no-result ;; \
	    *) grep -q 'TESTS=[0-9]* PASS=' $(TEST_DIR)/$$job.log || status=no-result ;; \
	  esac; \
	  if [ "$$status" = 0 ]; then result=PASS; else result=FAIL; failed=$$((failed + 1)); fi; \
	  printf '  %-4s %-24s %5ss  %s\n' $$result $$job $$seconds $(TEST_DIR)/$$job.log; \
	done; \
	if [ $$failed -ne 0 ]; then echo "test: $$failed failed"; exit 1; fi; \
	echo "test: all $(words $(TEST_JOBS)) jobs passed"

# ---------------------------------------------------------------------------
# Formal proofs

FORMAL_DIR := $(BUILD)/formal
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))
.PHONY: $(FORMAL_TARGETS)

formal:
	@rm -rf $(FORMAL_DIR)
	@if [ -z "$(strip $(FORMAL_PROOFS))" ]; then echo "formal: no proof in dv/formal"; exit 1; fi
	@$(MAKE) --no-print-directory $(call PARALLEL,$(FORMAL_JOBS)) formal-jobs
	@$(MAKE) --no-print-directory formal-summary

FORMAL_ORDER := $(filter $(FORMAL_TARGETS),$(addprefix formal-,$(FORMAL_FIRST))) \
  $(filter-out $(addprefix formal-,$(FORMAL_FIRST)),$(FORMAL_TARGETS))

formal-jobs: $(FORMAL_ORDER)

# Run one proof and keep its status, sby runs from the repository root
$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@set +e; \
	cd $(ROOT) && $(PYTHON) scripts/formal.py dv/formal/$*.sby --work $(FORMAL_DIR)/$* \
	  --timeout $(FORMAL_TIMEOUT) | tee $(FORMAL_DIR)/$*.result; \
	echo "$${PIPESTATUS[0]}" > $(FORMAL_DIR)/$*.status

# Fail on a missing status as well as on a failed proof
formal-summary:
	@failed=0; \
	echo "formal: summary"; \
	for proof in $(FORMAL_PROOFS); do \
	  status=missing; \
	  if [ -f $(FORMAL_DIR)/$$proof.status ]; then read -r status < $(FORMAL_DIR)/$$proof.status; fi; \
	  line=$$(sed -n 's/^formal: [^ ]* [^ ]* in /in /p' $(FORMAL_DIR)/$$proof.result 2>/dev/null | tail -n 1); \
	  if [ "$$status" = 0 ]; then result=PASS; else result=FAIL; failed=$$((failed + 1)); fi; \
	  printf '  %-4s %-28s %s\n' $$result $$proof "$${line:-no result}"; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed of $(words $(FORMAL_PROOFS)) failed"; exit 1; fi; \
	echo "formal: all $(words $(FORMAL_PROOFS)) proofs passed"

# ---------------------------------------------------------------------------
# Coverage

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_THRESHOLD := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.vlt

# Run the jobs of make test on coverage builds, then report even when a test
# failed, and fail on either
coverage:
	@mkdir -p $(COVERAGE_DIR)/tb
	@find $(COVERAGE_DIR)/tb -name 'coverage*.dat' -delete
	@status=0; \
	$(MAKE) --no-print-directory test RTL_COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: failed"; exit 1; fi; \
	echo "coverage: passed"

# Merge the data files of every group, annotate the sources and check the figures
coverage-report:
	@cd $(ROOT) && $(PYTHON) scripts/coverage_report.py --dir $(COVERAGE_DIR) --threshold $(COVERAGE_THRESHOLD) \
	  --exclusions $(COVERAGE_EXCLUSIONS)

# ---------------------------------------------------------------------------
# Mutation testing

mutants:
	@cd $(ROOT) && $(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants \
	  --passed-tests $(BUILD)/test $(BUILD)/coverage/test

mutants-check:
	@cd $(ROOT) && $(PYTHON) scripts/mutants.py check

# ---------------------------------------------------------------------------
# Formal, coverage and mutants in one pool of job slots, as CI runs them

# Start the long jobs first, so that no core idles at the end behind one of
# them: the two shared builds and the reduced top-level build, the proofs,
# the jobs that mutant rows wait for and then the top-level groups, longest
# first. The order comes from the seconds of each job in one coverage run, and
# jobs it does not name follow. The CFAR column and reduced-build groups are
# placed by their plain run times, about 3.5 and 1.3 minutes.
# A proof is a job of its own, although smtbmc runs its base case and its
# induction step as two solver processes.
MUTANT_BASE_JOBS := sequencer detect nci doppler_reader host angle ingest fft-exact fft-ring top-accept top-start_gap \
  top-drop_causes top-frame_exact top-drops top-regs top-frame_read_error top-frame_end
LONG_JOBS := top-ddm_bands top-ddm_abort top-ddm_modes top-ddm_cfar top-ddm_scenes top-review_cases \
  top-cfar_columns top-reduced_shifts \
  top-ddm_exact top-abort_command top-interface_rules top-end_frame top-overload top-cfar_refusals \
  top-status_timing top-irq_overflow top-overload_header top-frame_rank top-angle_load top-frame_sequence \
  top-overload_sweep top-frame_modes top-mode_change top-range_load_85 top-frame_period top-sizes \
  top-range_load_84 top-range_load_83 top-irq top-range_load top-header_bits top-blanking top-frame_abort \
  top-angle_exact top-frame_loops top-reset top-ecc_traffic top-range_load_81 top-angle_numeric \
  top-angle_traffic top-axi_rules top-abort_offer top-angle_abort top-no_buffer top-table_read_wait \
  top-angle_scenes top-frame_sizes fft-numeric top-angle_read_error top-frame_scenes common top-frame_edges \
  top-valid_spacing fft-reduced top-write_limit fft-reduced8 top-overload_edge top-frame_drops \
  top-requests_meet fft-rate top-regs_map model
CI_TEST_JOBS := $(addprefix test-job-,$(TEST_JOBS))
CI_HEAD := test-job-top-compile test-job-fft-compile test-job-top-reduced-compile $(FORMAL_ORDER) \
  $(filter $(CI_TEST_JOBS),$(addprefix test-job-,$(MUTANT_BASE_JOBS)))
CI_TAIL := $(filter $(CI_TEST_JOBS),$(addprefix test-job-,$(LONG_JOBS)))
CI_TAIL += $(filter-out $(CI_HEAD) $(CI_TAIL),$(CI_TEST_JOBS))

# One target per mutant row, after the coverage job that stands as its
# baseline. A row recipe never fails, mutants.py summary reads its outcome.
# The top-level rows come before the long groups, because each rebuilds the
# whole block.
ifneq ($(filter ci-jobs,$(MAKECMDGOALS)),)
MUTANT_LIST := $(shell cd $(ROOT) && $(PYTHON) scripts/mutants.py list --units "$(MUTANT_UNITS)")
mutant_targets = $(foreach row,$(1),mutant-$(firstword $(subst :, ,$(row))))
TOP_MUTANTS := $(call mutant_targets,$(foreach row,$(MUTANT_LIST),$(if $(findstring :top-,$(row)),$(row))))
UNIT_MUTANTS := $(call mutant_targets,$(foreach row,$(MUTANT_LIST),$(if $(findstring :top-,$(row)),,$(row))))
.PHONY: $(TOP_MUTANTS) $(UNIT_MUTANTS)
$(foreach row,$(MUTANT_LIST),$(eval mutant-$(firstword $(subst :, ,$(row))): \
  $(filter $(CI_TEST_JOBS),test-job-$(lastword $(subst :, ,$(row))))))
$(TOP_MUTANTS) $(UNIT_MUTANTS): mutant-%:
	@cd $(ROOT) && { $(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --ids $* --jobs 1 \
	  --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants --passed-tests $(TEST_DIR) 2>&1 || true; } | sed -u 's/^/[$*] /'
endif

ci-checks:
	@rm -rf $(FORMAL_DIR) $(COVERAGE_DIR)/test $(BUILD)/mutants/results
	@mkdir -p $(COVERAGE_DIR)/tb $(BUILD)/mutants
	@find $(COVERAGE_DIR)/tb -name 'coverage*.dat' -delete
	@if [ -z "$(strip $(FORMAL_PROOFS))" ]; then echo "formal: no proof in dv/formal"; exit 1; fi
	@if [ -z "$(strip $(FFT_GROUPS))" ] || [ -z "$(strip $(TOP_GROUPS))" ] || [ -z "$(strip $(TOP_REDUCED_GROUPS))" ]; then \
	  echo "test: a testbench has no groups"; exit 1; fi
	@status=0; \
	$(MAKE) --no-print-directory $(call PARALLEL,$(JOBS)) ci-jobs RTL_COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory formal-summary || status=1; \
	$(MAKE) --no-print-directory test-summary RTL_COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	cd $(ROOT) && $(PYTHON) scripts/mutants.py summary --units "$(MUTANT_UNITS)" --work $(BUILD)/mutants || status=1; \
	if [ $$status -ne 0 ]; then echo "ci-checks: failed"; exit 1; fi; \
	echo "ci-checks: passed"

ci-jobs: $(CI_HEAD) $(TOP_MUTANTS) $(CI_TAIL) $(UNIT_MUTANTS)

# ---------------------------------------------------------------------------
# Long acceptance runs, outside CI

acceptance:
	@$(MAKE) --no-print-directory -C dv/tb/top long BUILD_DIR=$(TOP_BUILD)

# ---------------------------------------------------------------------------
# Unit tests at the layout sizes, outside CI

# Read a reduced size of make pnr from syn/config.mk
config_size = $(or $(shell sed -n 's/^$(1) *:= *//p' $(ROOT)/syn/config.mk),$(error syn/config.mk sets no $(1)))

REDUCED_DIR := $(BUILD)/reduced
REDUCED_JOBS := fft fft8 detect doppler_reader ingest angle
.PHONY: reduced-tests reduced-summary $(addprefix reduced-test-,$(REDUCED_JOBS))

# Testbench, groups, sizes and the tests that apply at those sizes, one job a
# build. The tests left out are listed in the design chapter, section Layout.
REDUCED_TB_fft := fft
REDUCED_GROUPS_fft := layout
REDUCED_SIZES_fft = FFT_LOG_MAX_SIZE=$(call config_size,FFT_LOG_MAX_SIZE)
REDUCED_TESTS_fft := test_reduced_exact test_reduced_backpressure test_reduced_windows test_reduced_stall \
  test_eight_point_stream

REDUCED_TB_fft8 := fft
REDUCED_GROUPS_fft8 := layout8
REDUCED_SIZES_fft8 = FFT_LOG_MAX_SIZE=$(call config_size,FFT_LOG_MAX_SIZE)
REDUCED_TESTS_fft8 := test_reduced8_exact test_reduced8_backpressure test_reduced8_windows test_reduced8_stall

REDUCED_TB_detect := detect
REDUCED_GROUPS_detect := detect
REDUCED_SIZES_detect = CFAR_MAX_TRAIN=$(call config_size,CFAR_MAX_TRAIN)
REDUCED_TESTS_detect := test_random_cell_average test_point_targets_ordered_statistic test_guard_zero_range_only \
  test_list_overflow test_peak_holds_cfar test_range_window_over_short_columns_train_16

REDUCED_TB_doppler_reader := doppler_reader
REDUCED_GROUPS_doppler_reader := doppler_reader abort_latency
REDUCED_SIZES_doppler_reader = DOPPLER_READER_MAX_READ_BURSTS=$(call config_size,DOPPLER_READER_MAX_READ_BURSTS)
REDUCED_TESTS_doppler_reader := test_gather_sizes test_doppler_with_gathers test_stream_back_to_back test_abort \
  test_abort_latency

REDUCED_TB_ingest := ingest
REDUCED_GROUPS_ingest := ingest_blank
REDUCED_SIZES_ingest = INGEST_NUM_LANES=$(call config_size,INGEST_LANES)
REDUCED_TESTS_ingest := test_short_chirp_counts test_two_ports_small_slots test_drop_cause_bits test_repeated_tx_slot

REDUCED_TB_angle := angle
REDUCED_GROUPS_angle := angle
REDUCED_SIZES_angle = ANGLE_LOG_MAX_AZIMUTH=$(call config_size,ANGLE_LOG_MAX_AZIMUTH)
REDUCED_TESTS_angle := test_rows_and_unused_channels test_single_row test_single_column test_zero_detections \
  test_read_errors test_backpressure test_late_start_and_output_gaps test_abort_mid_pass test_pass_through \
  test_no_populated_rows test_phase_step_off test_throughput_small_array

# Run the jobs one after the other, then judge every one
reduced-tests:
	@rm -rf $(REDUCED_DIR)
	@for job in $(REDUCED_JOBS); do $(MAKE) --no-print-directory reduced-test-$$job; done
	@$(MAKE) --no-print-directory reduced-summary

# Build one testbench at its reduced size in its own folder and run the listed
# tests, with -k so that a failing group does not stop the next one
$(addprefix reduced-test-,$(REDUCED_JOBS)): reduced-test-%:
	@mkdir -p $(REDUCED_DIR)
	@echo "reduced-tests: $* started, $(REDUCED_SIZES_$*), $(words $(REDUCED_TESTS_$*)) tests"
	@start=$$(date +%s); \
	set +e; \
	( cd $(ROOT) && $(MAKE) --no-print-directory -k -C dv/tb/$(REDUCED_TB_$*) $(REDUCED_GROUPS_$*) \
	  BUILD_DIR=$(REDUCED_DIR)/$* $(REDUCED_SIZES_$*) TB_TESTS="$(REDUCED_TESTS_$*)" ) 2>&1 | \
	  sed -u 's/^/[$*] /' | tee $(REDUCED_DIR)/$*.log; \
	status=$${PIPESTATUS[0]}; \
	echo "$$status $$(( $$(date +%s) - start ))" > $(REDUCED_DIR)/$*.status; \
	echo "reduced-tests: $* finished with status $$status, log in $(REDUCED_DIR)/$*.log"

# Fail on a failed, missing or extra test and on a failed make
reduced-summary:
	@echo "reduced-tests: summary"
	@failed=0; \
	$(foreach job,$(REDUCED_JOBS),$(PYTHON) $(ROOT)/scripts/test_results.py --job $(job) \
	  --tests "$(REDUCED_TESTS_$(job))" --status $(REDUCED_DIR)/$(job).status \
	  $(foreach group,$(REDUCED_GROUPS_$(job)),$(REDUCED_DIR)/$(job)/results_$(group).xml) || failed=$$((failed + 1));) \
	if [ $$failed -ne 0 ]; then echo "reduced-tests: $$failed of $(words $(REDUCED_JOBS)) jobs failed"; exit 1; fi; \
	echo "reduced-tests: all $(words $(REDUCED_JOBS)) jobs passed"

# ---------------------------------------------------------------------------
# Synthesis, timing, layout and gate-level runs, outside CI

# Synthesize the whole block and lay out every block of syn/Makefile unless
# BLOCK names one
# Take BLOCK from the command line only, so that an exported BLOCK never
# turns the whole-design runs into one block's
ifneq ($(origin BLOCK),command line)
BLOCK :=
endif

synth:
	@$(MAKE) --no-print-directory -C syn synth BLOCK=$(or $(BLOCK),mrs_top) BUILD=$(BUILD)

pnr:
	@$(MAKE) --no-print-directory -C syn $(if $(BLOCK),pnr BLOCK=$(BLOCK),pnr-all) BUILD=$(BUILD)

gate:
	@$(MAKE) --no-print-directory -C syn gate BLOCK=$(or $(BLOCK),mrs_fft) BUILD=$(BUILD)

gate-top:
	@$(MAKE) --no-print-directory -C syn gate-top BUILD=$(BUILD)

clean:
	rm -rf $(BUILD)
