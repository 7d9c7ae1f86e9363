# Common-module unit tests

BUILD_DIR ?= $(abspath ../../../build/tb/common)
UNITS := secded fifo fifo_ram ram_1r1w host_counter

.PHONY: all macros clean $(UNITS)

all: $(UNITS)

$(UNITS):
	@echo "=== unit $@"
	rm -f $(abspath $(BUILD_DIR))/$@/results.xml
	$(MAKE) -j1 -f unit.mk UNIT=$@ \
	    SIM_BUILD=$(abspath $(BUILD_DIR))/$@ \
	    COCOTB_RESULTS_FILE=$(abspath $(BUILD_DIR))/$@/results.xml

# Rerun the RAM users on the macro models, with depths that need macros
macros:
	@echo "=== unit fifo_ram on macro models"
	rm -f $(abspath $(BUILD_DIR))/fifo_ram_macros/results.xml
	$(MAKE) -j1 -f unit.mk UNIT=fifo_ram MACROS=1 \
	    SIM_BUILD=$(abspath $(BUILD_DIR))/fifo_ram_macros \
	    COCOTB_RESULTS_FILE=$(abspath $(BUILD_DIR))/fifo_ram_macros/results.xml
	@echo "=== unit ram_1r1w on macro models"
	rm -f $(abspath $(BUILD_DIR))/ram_1r1w_macros/results.xml
	$(MAKE) -j1 -f unit.mk UNIT=ram_1r1w MACROS=1 UNIT_DEPTH=1024 \
	    SIM_BUILD=$(abspath $(BUILD_DIR))/ram_1r1w_macros \
	    COCOTB_RESULTS_FILE=$(abspath $(BUILD_DIR))/ram_1r1w_macros/results.xml

clean:
	rm -rf $(BUILD_DIR) __pycache__
