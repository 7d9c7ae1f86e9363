# One unit under cocotb and Verilator

SIM ?= verilator
TOPLEVEL_LANG = verilog

RTL ?= $(abspath ../../../rtl)
VERILOG_SOURCES = $(RTL)/pkg/mrs_pkg.sv \
                  $(RTL)/common/mrs_ram_sp.sv \
                  $(RTL)/common/mrs_ram_1r1w.sv \
                  $(RTL)/common/mrs_fifo.sv \
                  $(RTL)/common/mrs_fifo_ram.sv \
                  $(RTL)/common/mrs_secded_enc.sv \
                  $(RTL)/common/mrs_secded_dec.sv \
                  $(RTL)/checkers/mrs_fifo_chk.sv \
                  $(RTL)/checkers/mrs_handshake_chk.sv \
                  $(RTL)/checkers/mrs_ram_1r1w_chk.sv \
                  $(RTL)/checkers/mrs_common_bind.sv

COMPILE_ARGS += --assert --x-assign unique --x-initial unique
COCOTB_PLUSARGS += +verilator+rand+reset+2
BUILD_ARGS += -j 2 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

ifeq ($(UNIT),secded)
  COCOTB_TOPLEVEL = tb_secded
  COCOTB_TEST_MODULES = test_secded
  VERILOG_SOURCES += $(abspath tb_secded.sv)
else ifeq ($(UNIT),fifo)
  COCOTB_TOPLEVEL = mrs_fifo
  COCOTB_TEST_MODULES = test_fifo
  UNIT_WIDTH = 16
  UNIT_DEPTH = 5
else ifeq ($(UNIT),fifo_ram)
  COCOTB_TOPLEVEL = mrs_fifo_ram
  COCOTB_TEST_MODULES = test_fifo
  UNIT_WIDTH = 65
  UNIT_DEPTH = 576
else ifeq ($(UNIT),ram_1r1w)
  COCOTB_TOPLEVEL = mrs_ram_1r1w
  COCOTB_TEST_MODULES = test_ram_1r1w
  UNIT_WIDTH = 16
  UNIT_DEPTH = 64
else ifeq ($(UNIT),host_counter)
  COCOTB_TOPLEVEL = mrs_host_counter
  COCOTB_TEST_MODULES = test_host_counter
  VERILOG_SOURCES += $(RTL)/host/mrs_host_counter.sv
  COMPILE_ARGS += -GWidth=8 -GIncWidth=3
  export COUNTER_WIDTH = 8
  export COUNTER_INC_WIDTH = 3
else
  $(error unknown UNIT '$(UNIT)')
endif

# Take the synthesis branch of the RAM wrapper, on the macro models
ifeq ($(MACROS),1)
  COMPILE_ARGS += -DSYNTHESIS
  VERILOG_SOURCES += $(wildcard $(abspath ../../../syn/models)/fakeram7_*.sv)
endif

ifdef UNIT_WIDTH
  COMPILE_ARGS += -GWidth=$(UNIT_WIDTH) -GDepth=$(UNIT_DEPTH)
  export UNIT_WIDTH
  export UNIT_DEPTH
endif

# Count lines, branches and cover properties in a coverage build
ifeq ($(RTL_COVERAGE),1)
  COMPILE_ARGS += --coverage-line --coverage-user $(abspath ../../coverage/exclusions.vlt)
  CUSTOM_COMPILE_DEPS += $(abspath ../../coverage/exclusions.vlt)
  COCOTB_PLUSARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
