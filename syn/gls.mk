# Gate-level run of one top-level cocotb test in Icarus, on the synthesized
# netlist with the ASAP7 cell models and the project's macro models. The top
# Makefile passes GLS_NETLIST, GLS_BUILD, GLS_MODULE, GLS_TEST and SIM_BUILD.

ROOT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

SIM := icarus
TOPLEVEL_LANG := verilog
COCOTB_TOPLEVEL := tkv_top
COCOTB_TEST_MODULES := $(GLS_MODULE)
COCOTB_TEST_FILTER := $(GLS_TEST)
COCOTB_RESULTS_FILE := $(SIM_BUILD)/results.xml
VERILOG_SOURCES := $(GLS_NETLIST) $(wildcard $(CELL_MODELS)/*RVT*.v) $(CELL_MODELS)/empty.v \
  $(wildcard $(ROOT_DIR)/rtl/models/*.sv)
COMPILE_ARGS += -g2012
override PYTHON_BIN := $(PYTHON)

export PYTHONPATH := $(ROOT_DIR)/dv/tb:$(ROOT_DIR)/dv/tests:$(ROOT_DIR)/dv/model:$(PYTHONPATH)
export TKV_BUILD := $(GLS_BUILD)
export TKV_RESULTS := $(SIM_BUILD)/targets.txt

include $(shell $(PYTHON) -m cocotb_tools.config --makefiles)/Makefile.sim
