# Lint, elaboration and test targets of Tilefish-KVPA

PYTHON ?= python3
BUILD_DIR ?= $(CURDIR)/build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

export PYTHON

SIM_LIST := rtl/tkv_sim.f

BUILDS := default small mid
PARAMS_default := NUM_PAGES=1048576 MAX_ORDER=10 NUM_STREAMS=8
PARAMS_small := NUM_PAGES=4096 MAX_ORDER=4 NUM_STREAMS=1
PARAMS_mid := NUM_PAGES=16384 MAX_ORDER=10 NUM_STREAMS=4

UNIT_DIRS := $(sort $(wildcard dv/unit/*/))

.PHONY: all lint elab test unit clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab unit test

lint: $(addprefix lint-,$(BUILDS))

# Verilator stops on any warning, and slang does with -Werror
$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module tkv_top -F $(SIM_LIST) $(addprefix -G,$(PARAMS_$*))
	$(SLANG) -Werror --top tkv_top -F $(SIM_LIST) $(addprefix -G,$(PARAMS_$*))

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the macro libraries cannot be read"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	ELAB_PARAMS="$(PARAMS_$*)" ELAB_RTLIL=$(BUILD_DIR)/elab/$*.il TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl

test:
	$(MAKE) -C dv test

# Every folder under dv/unit must have a Makefile with a test target. All
# folders run, and the target fails at the end if any of them failed.
unit:
	@test -n "$(UNIT_DIRS)" || { echo "no unit tests under dv/unit"; exit 1; }
	@fail=0; \
	for dir in $(UNIT_DIRS); do \
	  name=$$(basename $$dir); \
	  if [ ! -f $$dir/Makefile ]; then \
	    echo "FAILED: $$dir has no Makefile"; fail=1; continue; \
	  fi; \
	  $(MAKE) --no-print-directory -C $$dir test BUILD_DIR=$(BUILD_DIR)/unit/$$name \
	    || { echo "FAILED: unit test $$name"; fail=1; }; \
	done; \
	exit $$fail

clean:
	rm -rf $(BUILD_DIR)
