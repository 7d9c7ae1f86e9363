# Common-module unit tests

GROUPS := secded fifo fifo_ram ram_1r1w host_counter
NAMED_GROUPS := fifo_ram_macros ram_1r1w_macros
BUILD_PER_GROUP := 1

TB_LISTS := mrs_common.f
TB_CHECKERS := mrs_fifo_chk mrs_handshake_chk mrs_ram_1r1w_chk mrs_common_bind
TB_WARNINGS :=

# Compile the small units unoptimised
BUILD_ARGS += OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

TB_TOPLEVEL_secded := tb_secded
TB_SOURCES_secded := tb_secded.sv

TB_TOPLEVEL_fifo := mrs_fifo
TB_TOPLEVEL_fifo_ram := mrs_fifo_ram
TB_TOPLEVEL_ram_1r1w := mrs_ram_1r1w
TB_MODULE_fifo_ram := test_fifo

TB_TOPLEVEL_host_counter := mrs_host_counter
TB_RTL_host_counter := rtl/host/mrs_host_counter.sv
TB_PARAMETERS_host_counter := -GWidth=8 -GIncWidth=3
TB_ENV_host_counter := COUNTER_WIDTH=8 COUNTER_INC_WIDTH=3

# Rerun the RAM users on the macro models, with depths that need macros
TB_TOPLEVEL_fifo_ram_macros := mrs_fifo_ram
TB_TOPLEVEL_ram_1r1w_macros := mrs_ram_1r1w
TB_MODULE_fifo_ram_macros := test_fifo
TB_MODULE_ram_1r1w_macros := test_ram_1r1w
TB_RTL_fifo_ram_macros = $(MACRO_MODELS)
TB_RTL_ram_1r1w_macros = $(MACRO_MODELS)
MACRO_MODELS = $(wildcard $(REPO_ROOT)/syn/models/fakeram7_*.sv)

# Width and depth of the FIFO and RAM builds, also given to their tests. The
# macro builds take the synthesis branch of the RAM wrapper.
SIZE_fifo := 16 5
SIZE_fifo_ram := 65 576
SIZE_ram_1r1w := 16 64
SIZE_fifo_ram_macros := 65 576
SIZE_ram_1r1w_macros := 16 1024
SIZE = $(SIZE_$(GROUP))
TB_PARAMETERS = $(if $(SIZE),-GWidth=$(word 1,$(SIZE)) -GDepth=$(word 2,$(SIZE))) \
  $(if $(filter %_macros,$(GROUP)),-DSYNTHESIS)
TB_ENV = $(if $(SIZE),UNIT_WIDTH=$(word 1,$(SIZE)) UNIT_DEPTH=$(word 2,$(SIZE)))

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk

.PHONY: macros
macros: $(NAMED_GROUPS)
