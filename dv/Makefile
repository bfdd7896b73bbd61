# Top-level cocotb tests of the page allocator, one Verilator build per parameter set

# Any Python with cocotb and pytest, such as the one of an activated venv
PYTHON ?= python3
DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(abspath $(DV_DIR)/..)
BUILD_ROOT := $(ROOT_DIR)/build

BUILDS := $(shell $(PYTHON) $(DV_DIR)/tb/tkv_config.py names)
SWEEP_BUILDS := $(shell $(PYTHON) $(DV_DIR)/tb/tkv_config.py sweep-names)
TEST_MODULES := test_tkv_alloc,test_tkv_free,test_tkv_meet,test_tkv_traffic,test_tkv_corner,test_tkv_hazard,test_tkv_load,test_tkv_pool,test_tkv_regs,test_tkv_review

ifeq ($(BUILD),)

.PHONY: test test-model targets sweep sweep-targets $(addprefix test-,$(BUILDS) $(SWEEP_BUILDS)) clean

# The builds are independent, so make -j runs them side by side
test: test-model $(addprefix test-,$(BUILDS))

test-model:
	cd $(DV_DIR)/model && $(PYTHON) -m pytest -q -p no:cacheprovider test_model.py

$(addprefix test-,$(BUILDS) $(SWEEP_BUILDS)): test-%:
	$(MAKE) --no-print-directory BUILD=$* sim

# Every corner of the parameter ranges, outside CI. Each build compiles on
# its own, so run it with make -k -j.
sweep: $(addprefix test-,$(SWEEP_BUILDS))

sweep-targets:
	$(PYTHON) $(DV_DIR)/tb/tkv_results.py $(BUILD_ROOT) $(SWEEP_BUILDS)

# Table of every measured figure from the last run of each build, for the
# results in the README. It fails on a missing build or an unlisted miss.
targets:
	$(PYTHON) $(DV_DIR)/tb/tkv_results.py $(BUILD_ROOT) $(BUILDS)

clean:
	rm -rf $(addprefix $(BUILD_ROOT)/sim_,$(BUILDS) $(SWEEP_BUILDS))

else

SIM := verilator
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := tkv_top
COCOTB_TEST_MODULES := $(TEST_MODULES)
SIM_BUILD := $(BUILD_ROOT)/sim_$(BUILD)
COCOTB_RESULTS_FILE := $(SIM_BUILD)/results.xml
override PYTHON_BIN := $(PYTHON)

# The file list holds every source of the simulation build
RTL_LIST := $(ROOT_DIR)/rtl/tkv_sim.f
VERILOG_SOURCES :=
CUSTOM_COMPILE_DEPS := $(RTL_LIST) $(wildcard $(ROOT_DIR)/rtl/*.sv $(ROOT_DIR)/rtl/*/*.sv)
COMPILE_ARGS += -F $(RTL_LIST)
COMPILE_ARGS += --assert
# UNOPTFLAT flags a chain through the bits of one packed vector as a loop.
# It costs simulation speed only, and real loops are caught by Yosys in elab.
COMPILE_ARGS += -Wno-UNOPTFLAT
COMPILE_ARGS += $(shell $(PYTHON) $(DV_DIR)/tb/tkv_config.py gflags $(BUILD))
COCOTB_PLUSARGS += $(shell $(PYTHON) $(DV_DIR)/tb/tkv_config.py plusargs $(BUILD))
# The filter is quoted because cocotb passes it through a shell
BUILD_TESTS := $(shell $(PYTHON) $(DV_DIR)/tb/tkv_config.py tests $(BUILD))
ifneq ($(BUILD_TESTS),)
COCOTB_TEST_FILTER ?= '$(BUILD_TESTS)'
endif

# Lean C++ builds keep the compile inside the time budget of CI
BUILD_ARGS += -j 2 OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

export PYTHONPATH := $(DV_DIR)/tb:$(DV_DIR)/tests:$(DV_DIR)/model:$(PYTHONPATH)
export TKV_BUILD := $(BUILD)
export TKV_RESULTS := $(SIM_BUILD)/targets.txt

include $(shell $(PYTHON) -m cocotb_tools.config --makefiles)/Makefile.sim

endif
