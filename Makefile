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

lint: $(addprefix lint-,$(BUILDS)) lint-xlate lint-header

# Each register header must compile on its own as C
CC ?= cc
lint-header:
	$(CC) -fsyntax-only -Wall -Wextra -Werror -x c sw/include/tkv_regs.h
	$(CC) -fsyntax-only -Wall -Wextra -Werror -x c sw/include/tkv_xlate_regs.h

# Verilator stops on any warning, and slang does with -Werror
$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module tkv_top -F $(SIM_LIST) $(addprefix -G,$(PARAMS_$*))
	$(SLANG) -Werror --top tkv_top -F $(SIM_LIST) $(addprefix -G,$(PARAMS_$*))

# Three builds of the translation unit, with the parameters that the
# testbench's build table gives them
XLATE_SIM_LIST := rtl/tkv_xlate_sim.f
XLATE_BUILDS := xl_default xl_small xl_mid xl_wide
xlate_params = $(patsubst -G%,%,$(filter -G%,$(shell PYTHONPATH=dv/model $(PYTHON) dv/tb/tkv_xlate_config.py gflags $1)))
$(foreach build,$(XLATE_BUILDS),$(eval PARAMS_$(build) := $(call xlate_params,$(build))))

.PHONY: lint-xlate $(addprefix lint-,$(XLATE_BUILDS)) $(addprefix elab-,$(XLATE_BUILDS))

lint-xlate: $(addprefix lint-,$(XLATE_BUILDS))

$(addprefix lint-,$(XLATE_BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module tkv_xlate_top rtl/tkv_xlate_lint.vlt -F $(XLATE_SIM_LIST) $(addprefix -G,$(PARAMS_$*))
	$(SLANG) -Werror --top tkv_xlate_top -F $(XLATE_SIM_LIST) $(addprefix -G,$(PARAMS_$*))

elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-,$(XLATE_BUILDS))

$(addprefix elab-,$(XLATE_BUILDS)): ELAB_ENV = ELAB_TOP=tkv_xlate_top ELAB_LIST=rtl/tkv_xlate_rtl.f

$(addprefix elab-,$(BUILDS) $(XLATE_BUILDS)): elab-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the macro libraries cannot be read"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_ENV) ELAB_PARAMS="$(PARAMS_$*)" ELAB_RTLIL=$(BUILD_DIR)/elab/$*.il TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl

test: unit top

top: top-sim
	$(MAKE) -C dv targets BUILD_ROOT=$(BUILD_DIR)

# The allocator's and the translation unit's builds, side by side under make -j
top-sim: top-sim-alloc top-sim-xlate

top-sim-alloc:
	$(MAKE) -C dv test BUILD_ROOT=$(BUILD_DIR) COMPILE_JOBS=

top-sim-xlate:
	$(MAKE) -C dv test-xlate BUILD_ROOT=$(BUILD_DIR) COMPILE_JOBS=

# Coverage is read from the same top-level runs as make test
coverage: top-sim
	$(MAKE) -C dv coverage BUILD_ROOT=$(BUILD_DIR)

# What CI runs, with make -k -j so that the independent parts go side by side.
# make starts prerequisites in the order listed, so the longest chains come
# first: the top-level simulations, then the mutants and the proofs.
ci: top-sim mutants formal unit-free_map unit elab lint test coverage

# SymbiYosys proofs, one solver process each. sby exits nonzero on a failed,
# undecided or timed-out proof, and the status file must then read PASS.
SBY ?= sby
FORMAL_DIR ?= $(BUILD_DIR)/formal
# Longest proofs first
FORMAL_PROOFS := top_own top_own_traffic xlate_done free_queue frontend_fair order_table rsp_slots \
  frontend_claim split_plan frontend_order issue
FORMAL_TOOLS := $(SBY) yosys-smtbmc bitwuzla yices-smt2 yosys-abc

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

# Deliberate test bugs of the allocator (dv/mutants/mutants.tsv) and of the
# translation unit (dv/mutants/xlate_mutants.tsv), each on its own copy of
# rtl/ and dv/ under build/mutants. Every run takes a job slot of make, and at
# most MUTANT_JOBS run at once, so that the mutants leave slots to the
# top-level simulations.
MUTANT_JOBS ?= 4

.PHONY: mutants

mutants:
	TMPDIR=/tmp $(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --work $(BUILD_DIR)/mutants

# Murphi models of the translation unit's invalidation and fill protocol,
# outside CI. rumur turns each model into C, which runs under a time limit.
# Every run ends in a state with no move once its lookups and invalidations
# are spent, so deadlock is checked by the liveness properties instead of
# rumur's own detection.
RUMUR ?= rumur
MODEL_DIR ?= $(BUILD_DIR)/murphi
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
MODELS := msg pipe

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

$(addprefix model-,$(MODELS)): model-%:
	@command -v $(RUMUR) >/dev/null || { echo "model-$*: rumur is not on PATH (apt-get install rumur)"; exit 1; }
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --quiet --deadlock-detection off --threads $(MODEL_THREADS) \
	  --output $(MODEL_DIR)/$*.c dv/murphi/tkv_xlate_$*.m
	$(CC) -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	@start=$$(date +%s); timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1; \
	  rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 124 ]; then echo "model-$*: no result within $(MODEL_TIMEOUT) s"; exit 1; fi; \
	  grep -q 'No error found' $(MODEL_DIR)/$*.log && [ $$rc -eq 0 ] \
	    || { grep -v 'states explored' $(MODEL_DIR)/$*.log | tail -n 40; echo "model-$*: FAIL"; exit 1; }; \
	  echo "model-$*: PASS, $$(grep -o '[0-9]* states, [0-9]* rules fired' $(MODEL_DIR)/$*.log) in $$seconds s"

# Every folder under dv/unit must have a Makefile with a test target
UNIT_NAMES := $(notdir $(patsubst %/,%,$(UNIT_DIRS)))

.PHONY: ci top top-sim top-sim-alloc top-sim-xlate $(addprefix unit-,$(UNIT_NAMES))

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

# Both builds timed after global placement and the resizer step, which
# buffers the high-fanout nets that synthesis leaves bare. Each shares the
# synthesis of its synth target and runs on one core.
# The 520 macros take about 241,000 um^2 with their halos, and
# syn/macro_place.tcl stands them in columns, so the automatic macro placer
# finds none left to place. The floorplan removes the synthesis buffers
# instead of repairing timing, global placement runs without its timing and
# routability passes, and the flow's metric reports are skipped, because they
# took most of the floorplan time at 2^14 pages. Placement density comes
# from PLACE_DENSITY_LB_ADDON in the config.
RESIZED_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) FLOW_VARIANT=$* \
  NUM_CORES=1 $(PARAMS_$*) REMOVE_ABC_BUFFERS=1 \
  GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 SKIP_REPORT_METRICS=1

.PHONY: $(addprefix synth-resized-,$(SYNTH_BUILDS))

$(addprefix synth-resized-,$(SYNTH_BUILDS)): synth-resized-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(RESIZED_FLOW) 3_4_place_resized
	$(RESIZED_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=resized_report \
	  TKV_REPORT_STAGE=resized

# Both builds through detailed placement and the flow's post-placement timing
# repair, with timing-driven global placement and every core. This is the
# placed figure of record. The macros are placed as in the resized run.
PLACED_CORES ?= $(shell nproc)
PLACED_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) FLOW_VARIANT=$*_placed \
  NUM_CORES=$(PLACED_CORES) $(PARAMS_$*) SKIP_REPORT_METRICS=1

.PHONY: $(addprefix synth-placed-,$(SYNTH_BUILDS))

$(addprefix synth-placed-,$(SYNTH_BUILDS)): synth-placed-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(PLACED_FLOW) place_repair_timing
	$(PLACED_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=placed_report \
	  TKV_REPORT_STAGE=placed

# The translation unit at its default build, before placement and placed
# with the flow's post-placement timing repair, with the same config and SDC
XLATE_SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) DESIGN_NAME=tkv_xlate_top \
  TKV_RTL_LIST=$(CURDIR)/rtl/tkv_xlate_rtl.f VERILOG_TOP_PARAMS= SKIP_REPORT_METRICS=1

.PHONY: synth-xlate synth-placed-xlate

synth-xlate:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(XLATE_SYNTH_FLOW) FLOW_VARIANT=xlate NUM_CORES=$(SYNTH_CORES) synth
	$(XLATE_SYNTH_FLOW) FLOW_VARIANT=xlate NUM_CORES=$(SYNTH_CORES) run \
	  RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=synth_report

synth-placed-xlate:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(XLATE_SYNTH_FLOW) FLOW_VARIANT=xlate_placed NUM_CORES=$(PLACED_CORES) place_repair_timing
	$(XLATE_SYNTH_FLOW) FLOW_VARIANT=xlate_placed NUM_CORES=$(PLACED_CORES) run \
	  RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=placed_report TKV_REPORT_STAGE=placed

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

# Place and route at 2^14 pages, one unit a run, because the whole build is
# far past what the flow takes in one run. Each unit is synthesized by the
# flow's own synth step with the same config and SDC.
PNR_UNITS := tkv_free_map_0 tkv_free_map_9 tkv_issue tkv_split_engine tkv_coalesce \
  tkv_order_table tkv_frontend tkv_init tkv_regs
PNR_PAGES := NUM_PAGES 16384 MAX_ORDER 10
PNR_MODULE_tkv_free_map_0 := tkv_free_map
PNR_MODULE_tkv_free_map_9 := tkv_free_map
PNR_PARAMS_tkv_free_map_0 := $(PNR_PAGES) ORDER 0
PNR_PARAMS_tkv_free_map_9 := $(PNR_PAGES) ORDER 9
PNR_PARAMS_tkv_issue := $(PNR_PAGES)
PNR_PARAMS_tkv_split_engine := $(PNR_PAGES)
PNR_PARAMS_tkv_coalesce := $(PNR_PAGES)
PNR_PARAMS_tkv_order_table := $(PNR_PAGES)
PNR_PARAMS_tkv_frontend := $(PNR_PAGES) NUM_STREAMS 8
PNR_PARAMS_tkv_init := $(PNR_PAGES)
PNR_PARAMS_tkv_regs := $(PNR_PAGES) NUM_STREAMS 8
# The engines have far more ports than cells, so their dies are sized for
# the pins. The coalescing engine's 947 pins did not fit the edges of a die
# sized by utilization, so it gets a fixed die of 240 um perimeter.
PNR_ARGS_tkv_coalesce := CORE_UTILIZATION= DIE_AREA="0 0 60 60" CORE_AREA="1.08 1.08 58.92 58.92"
PNR_ARGS_tkv_split_engine := CORE_UTILIZATION=14
# The order table and the front end filled their cores at 40% so densely that
# the detailed router still had thousands of violations after its first
# pass, so they get a larger core and a lower placement density.
PNR_ARGS_tkv_order_table := CORE_UTILIZATION=25 PLACE_DENSITY_LB_ADDON=0.10
PNR_ARGS_tkv_frontend := CORE_UTILIZATION=25 PLACE_DENSITY_LB_ADDON=0.10
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CORES ?= 1
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) FLOW_VARIANT=pnr_$* \
  DESIGN_NAME=$(or $(PNR_MODULE_$*),$*) VERILOG_TOP_PARAMS="$(PNR_PARAMS_$*)" \
  NUM_CORES=$(PNR_CORES) $(PNR_ARGS_$*)

.PHONY: pnr pnr-table $(addprefix pnr-,$(PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) --no-print-directory pnr-table

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp $(PNR_FLOW) finish

# One row a unit from the reports of every unit run so far
pnr-table:
	PNR_DIR=$(PNR_DIR) PNR_UNITS="$(PNR_UNITS)" $(PYTHON) syn/pnr_table.py

# Gate-level simulation of the smallest top-level build. The flow's synth
# step writes the netlist, we check that the reset and handshake copies of
# tkv_top are separate flops in it, and one top-level test runs on it in
# Icarus from unknown initial values.
GLS_BUILD := small
GLS_MODULE := test_tkv_alloc
GLS_TEST := test_alloc_every_order
GLS_DIR ?= $(BUILD_DIR)/gls
GLS_GFLAGS = $(shell $(PYTHON) dv/tb/tkv_config.py gflags $(GLS_BUILD) | sed 's/\\//g')
GLS_SIZE_FLAGS = $(filter -GNUM_PAGES=% -GMAX_ORDER=% -GNUM_STREAMS=%,$(GLS_GFLAGS))
GLS_SIZE = $(patsubst -G%,%,$(GLS_SIZE_FLAGS))
GLS_PARAMS = $(subst =, ,$(patsubst -G%,%,$(filter-out $(GLS_SIZE_FLAGS),$(GLS_GFLAGS))))
GLS_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(GLS_DIR) FLOW_VARIANT=gls_$(GLS_BUILD) \
  $(GLS_SIZE) NUM_CORES=1
GLS_NETLIST := $(GLS_DIR)/results/asap7/tkv_top/gls_$(GLS_BUILD)/1_2_yosys.v

.PHONY: gls gls-synth

gls-synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, so the OpenROAD flow cannot run"; exit 1; }
	TMPDIR=/tmp TKV_TOP_PARAMS="$(GLS_PARAMS)" $(GLS_FLOW) synth

gls: gls-synth
	$(PYTHON) syn/check_copies.py $(GLS_NETLIST) \
	  --num-pages $(patsubst NUM_PAGES=%,%,$(filter NUM_PAGES=%,$(GLS_SIZE))) \
	  --max-order $(patsubst MAX_ORDER=%,%,$(filter MAX_ORDER=%,$(GLS_SIZE)))
	rm -f $(GLS_DIR)/sim/results.xml
	TMPDIR=/tmp $(MAKE) --no-print-directory -f syn/gls.mk GLS_NETLIST=$(GLS_NETLIST) \
	  GLS_BUILD=$(GLS_BUILD) GLS_MODULE=$(GLS_MODULE) GLS_TEST=$(GLS_TEST) SIM_BUILD=$(GLS_DIR)/sim
	$(PYTHON) -c 'import sys, xml.etree.ElementTree as t; r = t.parse(sys.argv[1]).getroot(); \
	  cases = r.findall(".//testcase"); bad = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]; \
	  sys.exit(f"{len(bad)} of {len(cases)} gate-level tests failed" if bad or not cases else 0)' $(GLS_DIR)/sim/results.xml

clean:
	rm -rf $(BUILD_DIR)
