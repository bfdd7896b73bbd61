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

.PHONY: all lint lint-header elab test unit coverage clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

lint: $(addprefix lint-,$(BUILDS)) lint-header

# The register header must compile on its own as C
CC ?= cc
lint-header:
	$(CC) -fsyntax-only -Wall -Wextra -Werror -x c sw/include/tkv_regs.h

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

test: unit top

top: top-sim
	$(MAKE) -C dv targets

top-sim:
	$(MAKE) -C dv test

# Coverage is read from the same top-level runs as make test
coverage: top-sim
	$(MAKE) -C dv coverage

# What CI runs, with make -k -j so that the independent parts go side by side
ci: lint test elab coverage formal mutants

# SymbiYosys proofs, one solver process each. sby exits nonzero on a failed,
# undecided or timed-out proof, and the status file must then read PASS.
SBY ?= sby
FORMAL_DIR ?= $(BUILD_DIR)/formal
FORMAL_PROOFS := split_plan free_queue rsp_slots order_table
FORMAL_TOOLS := $(SBY) yosys-smtbmc bitwuzla yices-smt2

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "formal-$*: $$tool is not on PATH"; exit 1; }; \
	done
	@mkdir -p $(FORMAL_DIR)
	@cd dv/formal && TMPDIR=/tmp $(SBY) -f -j1 -d $(FORMAL_DIR)/$* tkv_$*.sby > $(FORMAL_DIR)/$*.log 2>&1 \
	  || { tail -n 15 $(FORMAL_DIR)/$*.log; echo "formal-$*: FAIL"; exit 1; }
	@read -r result rest < $(FORMAL_DIR)/$*/status && test "$$result" = PASS \
	  || { echo "formal-$*: no PASS in $(FORMAL_DIR)/$*/status"; exit 1; }
	@echo "formal-$*: PASS in $$(grep -o 'Elapsed clock time.*' $(FORMAL_DIR)/$*.log)"

# Deliberate test bugs of dv/mutants/mutants.tsv, each on its own copy of
# rtl/ and dv/ under build/mutants
MUTANT_JOBS ?= 3

.PHONY: mutants

mutants:
	TMPDIR=/tmp $(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --work $(BUILD_DIR)/mutants

# Every folder under dv/unit must have a Makefile with a test target
UNIT_NAMES := $(notdir $(patsubst %/,%,$(UNIT_DIRS)))

.PHONY: ci top top-sim $(addprefix unit-,$(UNIT_NAMES))

unit: $(addprefix unit-,$(UNIT_NAMES))

$(addprefix unit-,$(UNIT_NAMES)): unit-%:
	@test -f dv/unit/$*/Makefile || { echo "dv/unit/$* has no Makefile"; exit 1; }
	$(MAKE) --no-print-directory -C dv/unit/$* test BUILD_DIR=$(BUILD_DIR)/unit/$*

# Synthesis and post-synthesis timing on ASAP7. The pnr build is the size that
# goes through place and route, and the default build is the full size.
SYNTH_BUILDS := pnr default
PARAMS_pnr := NUM_PAGES=16384 MAX_ORDER=10 NUM_STREAMS=8
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_CORES ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) FLOW_VARIANT=$* \
  NUM_CORES=$(SYNTH_CORES) $(PARAMS_$*)

.PHONY: synth $(addprefix synth-,$(SYNTH_BUILDS)) $(addprefix synth-hier-,$(SYNTH_BUILDS))

synth: $(addprefix synth-,$(SYNTH_BUILDS)) synth-hier-pnr

$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=synth_report

# The same synthesis with every module kept, for the cells of each unit
HIER_FLOW = $(SYNTH_FLOW) FLOW_VARIANT=$*_hier SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0

$(addprefix synth-hier-,$(SYNTH_BUILDS)): synth-hier-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(HIER_FLOW) synth
	$(HIER_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/hier_table.tcl RUN_LOG_NAME_STEM=hier_table

# The full size timed after global placement and the resizer step, which
# buffers the high-fanout nets that synthesis leaves bare. It shares the
# synthesis of synth-default and runs on one core.
RESIZED_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) FLOW_VARIANT=default \
  NUM_CORES=1 $(PARAMS_default)

.PHONY: synth-resized-default

synth-resized-default:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(RESIZED_FLOW) 3_4_place_resized
	$(RESIZED_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=resized_report \
	  TKV_REPORT_STAGE=resized

# Synthesis and timing of one unit alone, with the same config and SDC. The
# free map, its queue and its pending buffer run at their order-0 size of the
# pnr build, and the walker at the deepest summary of the full size.
SYNTH_UNITS := tkv_issue tkv_split_engine tkv_free_queue tkv_free_pending tkv_free_map \
  tkv_coalesce tkv_frontend tkv_order_table tkv_mark_buffer tkv_refill_walker tkv_rsp_slots \
  tkv_regs
UNIT_PARAMS_tkv_issue := NUM_PAGES 1048576 MAX_ORDER 10
UNIT_PARAMS_tkv_split_engine := NUM_PAGES 1048576 MAX_ORDER 10
UNIT_PARAMS_tkv_free_queue := BLOCK_W 14
UNIT_PARAMS_tkv_free_pending := BLOCK_W 14
UNIT_PARAMS_tkv_free_map := NUM_PAGES 16384 MAX_ORDER 10 ORDER 0
UNIT_PARAMS_tkv_coalesce := NUM_PAGES 1048576 MAX_ORDER 10
UNIT_PARAMS_tkv_frontend := NUM_PAGES 1048576 MAX_ORDER 10 NUM_STREAMS 8
UNIT_PARAMS_tkv_order_table := NUM_PAGES 16384 MAX_ORDER 10
UNIT_PARAMS_tkv_mark_buffer := NUM_PAGES 16384 MAX_ORDER 10
UNIT_PARAMS_tkv_refill_walker := LEVELS 3 ADDR_W 14
UNIT_PARAMS_tkv_rsp_slots := TAG_W 8 RSP_SLOTS 2 WRITERS 3
UNIT_PARAMS_tkv_regs := NUM_PAGES 1048576 MAX_ORDER 10 NUM_STREAMS 8
UNIT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) FLOW_VARIANT=unit_$* \
  DESIGN_NAME=$* VERILOG_TOP_PARAMS="$(UNIT_PARAMS_$*)" NUM_CORES=1

.PHONY: synth-units $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

$(addprefix synth-unit-,$(SYNTH_UNITS)): synth-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(UNIT_FLOW) synth
	$(UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=synth_report

clean:
	rm -rf $(BUILD_DIR)
