# Top-level cocotb tests of the page allocator and the translation unit, one Verilator build per parameter set

# Any Python with cocotb and pytest, such as the one of an activated venv
PYTHON ?= python3
DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(abspath $(DV_DIR)/..)
BUILD_ROOT ?= $(ROOT_DIR)/build

BUILDS := $(shell $(PYTHON) $(DV_DIR)/tb/tkv_config.py names)
SWEEP_BUILDS := $(shell $(PYTHON) $(DV_DIR)/tb/tkv_config.py sweep-names)
TEST_MODULES := test_tkv_regs,test_tkv_alloc,test_tkv_free,test_tkv_hazard,test_tkv_refill,test_tkv_port,test_tkv_reset,test_tkv_reinit,test_tkv_traffic

# The translation unit has its own top level, file list and build table
XLATE_CONFIG := PYTHONPATH=$(DV_DIR)/model $(PYTHON) $(DV_DIR)/tb/tkv_xlate_config.py
XLATE_BUILDS := $(shell $(XLATE_CONFIG) names)
XLATE_TEST_MODULES := test_xlate_basic,test_xlate_review,test_xlate_inval,test_xlate_errors,test_xlate_random

ifeq ($(BUILD),)

.PHONY: test test-model targets sweep sweep-targets coverage coverage-code coverage-xlate coverage-plan
.PHONY: $(addprefix test-,$(BUILDS) $(SWEEP_BUILDS)) soak-xlate clean

# The builds are independent, so make -j runs them side by side
test: $(addprefix test-,$(BUILDS)) test-model

test-model:
	cd $(DV_DIR)/model && $(PYTHON) -m pytest -q -p no:cacheprovider test_model.py test_xlate_model.py

# Long builds run as several simulations of one compiled model, each with a
# group of test modules, so make -j runs them side by side. A group is a
# comma-separated list, and one more shard of the build takes every module
# that no group names. The shards are merged into the files that a single run
# writes. A filter given to make runs the build as one simulation.
SHARDS_default := test_tkv_alloc test_tkv_regs test_tkv_hazard
SHARDS_small := test_tkv_regs,test_tkv_reset test_tkv_port,test_tkv_hazard,test_tkv_free
SHARDS_mid := test_tkv_reset test_tkv_regs,test_tkv_hazard test_tkv_refill,test_tkv_port,test_tkv_alloc
SHARDS_chain := test_tkv_reset

comma := ,
space := $(subst ,, )
ifeq ($(origin COCOTB_TEST_FILTER),undefined)
SPLIT_BUILDS := $(foreach build,$(BUILDS),$(if $(SHARDS_$(build)),$(build)))
endif
UNSPLIT_BUILDS := $(filter-out $(SPLIT_BUILDS),$(BUILDS) $(SWEEP_BUILDS))

shard_numbers = $(shell seq 1 $(words $(SHARDS_$1) rest))
shard_modules = $(if $(filter $2,$(words $(SHARDS_$1) rest)),$(subst $(space),$(comma),$(strip \
  $(filter-out $(subst $(comma),$(space),$(SHARDS_$1)),$(subst $(comma),$(space),$(TEST_MODULES))))),$(word $2,$(SHARDS_$1)))

# The results, figures and coverage of the last run are removed first.
# cocotb removes them beside the run, and under make -j an old results file
# can be taken as up to date, which skips the simulation.
$(addprefix test-,$(UNSPLIT_BUILDS)): test-%:
	rm -f $(BUILD_ROOT)/sim_$*/results.xml $(BUILD_ROOT)/sim_$*/targets.txt $(BUILD_ROOT)/sim_$*/coverage.dat
	$(MAKE) --no-print-directory BUILD=$* sim

define split_build
.PHONY: test-$1 model-$1 $(addprefix shard-$1-,$(call shard_numbers,$1))

model-$1:
	rm -f $(addprefix $(BUILD_ROOT)/sim_$1/,results.xml targets.txt coverage.dat covers.txt)
	$(MAKE) --no-print-directory BUILD=$1 $(BUILD_ROOT)/sim_$1/Vtop

$(foreach shard,$(call shard_numbers,$1),shard-$1-$(shard)): shard-$1-%: model-$1
	rm -rf $(BUILD_ROOT)/sim_$1/shard_$$*
	mkdir -p $(BUILD_ROOT)/sim_$1/shard_$$*
	$(MAKE) --no-print-directory BUILD=$1 SHARD=$$* SHARD_MODULES=$$(call shard_modules,$1,$$*) sim

test-$1: $(addprefix shard-$1-,$(call shard_numbers,$1))
	$(PYTHON) $(DV_DIR)/tb/tkv_shards.py $(BUILD_ROOT)/sim_$1 $(addprefix $(BUILD_ROOT)/sim_$1/shard_,$(call shard_numbers,$1))
endef
$(foreach build,$(SPLIT_BUILDS),$(eval $(call split_build,$(build))))

# Every corner of the parameter ranges, outside CI. Each build compiles on
# its own, so run it with make -k -j.
sweep: $(addprefix test-,$(SWEEP_BUILDS))

sweep-targets:
	$(PYTHON) $(DV_DIR)/tb/tkv_results.py $(BUILD_ROOT) $(SWEEP_BUILDS)

# Table of every measured figure from the last run of each build, for the
# results in the README. It fails on a missing build or an unlisted miss.
targets:
	$(PYTHON) $(DV_DIR)/tb/tkv_results.py $(BUILD_ROOT) $(BUILDS)

# Line and branch coverage of every unit, merged over the last run of each
# build, and the cover points of the test plan. The translation unit's units
# are merged over its own builds and get a table of their own.
coverage: coverage-code coverage-xlate coverage-plan

coverage-code:
	$(PYTHON) $(DV_DIR)/tb/tkv_coverage.py $(BUILD_ROOT) $(BUILDS)

coverage-xlate:
	$(PYTHON) $(DV_DIR)/tb/tkv_coverage.py --block xlate $(BUILD_ROOT) $(XLATE_BUILDS)

coverage-plan:
	@test -f $(DV_DIR)/tb/tkv_cover.py || { echo "dv/tb/tkv_cover.py is missing, so the cover points cannot be checked"; exit 1; }
	$(PYTHON) $(DV_DIR)/tb/tkv_cover.py check $(BUILD_ROOT) $(BUILDS)

# Top-level tests of the translation unit, which make top-sim runs beside the
# allocator's builds
.PHONY: test-xlate $(addprefix test-,$(XLATE_BUILDS))

test-xlate: $(addprefix test-,$(XLATE_BUILDS))

$(addprefix test-,$(XLATE_BUILDS)): test-%:
	rm -f $(BUILD_ROOT)/sim_$*/results.xml $(BUILD_ROOT)/sim_$*/targets.txt $(BUILD_ROOT)/sim_$*/coverage.dat
	$(MAKE) --no-print-directory BUILD=$* sim

# Soak runs of the translation unit's seeded random tests need a build
soak-xlate:
	@echo "make soak-xlate needs BUILD, one of $(XLATE_BUILDS), and SEEDS as first:count"; exit 1

clean:
	rm -rf $(BUILD_ROOT)/coverage $(BUILD_ROOT)/coverage_xlate $(addprefix $(BUILD_ROOT)/sim_,$(BUILDS) $(SWEEP_BUILDS) $(XLATE_BUILDS))

else

SIM := verilator
TOPLEVEL_LANG := verilog
ifneq ($(filter $(BUILD),$(XLATE_BUILDS)),)
COCOTB_TOPLEVEL := tkv_xlate_top
COCOTB_TEST_MODULES := $(XLATE_TEST_MODULES)
RTL_LIST := $(ROOT_DIR)/rtl/tkv_xlate_sim.f
BUILD_CONFIG := $(XLATE_CONFIG)
else
COCOTB_TOPLEVEL := tkv_top
COCOTB_TEST_MODULES := $(TEST_MODULES)
# The file list holds every source of the simulation build
RTL_LIST := $(ROOT_DIR)/rtl/tkv_sim.f
BUILD_CONFIG := $(PYTHON) $(DV_DIR)/tb/tkv_config.py
endif
SIM_BUILD := $(BUILD_ROOT)/sim_$(BUILD)
COCOTB_RESULTS_FILE := $(SIM_BUILD)/results.xml
override PYTHON_BIN := $(PYTHON)

VERILOG_SOURCES :=
CUSTOM_COMPILE_DEPS := $(RTL_LIST) $(wildcard $(ROOT_DIR)/rtl/*.sv $(ROOT_DIR)/rtl/*/*.sv)
COMPILE_ARGS += -F $(RTL_LIST)
COMPILE_ARGS += --assert
# UNOPTFLAT flags a chain through the bits of one packed vector as a loop.
# It costs simulation speed only, and real loops are caught by Yosys in elab.
COMPILE_ARGS += -Wno-UNOPTFLAT
# Line coverage is compiled into every build, so make test also measures
# what make coverage reports. TKV_COVERAGE=0 leaves it out.
# A shard of a split build writes its results beside its own run
RUN_DIR := $(SIM_BUILD)$(if $(SHARD),/shard_$(SHARD))
ifneq ($(SHARD),)
COCOTB_TEST_MODULES := $(SHARD_MODULES)
COCOTB_RESULTS_FILE := $(RUN_DIR)/results.xml
endif

# Soak of the seeded random tests of the translation unit, outside CI. Each
# seed is one simulation of the compiled model in a folder of its own, so a
# run that stops the simulator loses no other seed, and make -j2 runs two.
# SEEDS is first:count, and LENGTH multiplies the lookups of every test.
SEEDS ?= 1000:10
LENGTH ?= 1
SOAK_ROOT := $(SIM_BUILD)/soak
soak_first := $(word 1,$(subst :, ,$(SEEDS)))
soak_count := $(or $(word 2,$(subst :, ,$(SEEDS))),1)
SOAK_SEEDS := $(shell seq $(soak_first) $$(( $(soak_first) + $(soak_count) - 1 )))
SOAK_RUNS := $(addsuffix _x$(LENGTH),$(addprefix seed_,$(SOAK_SEEDS)))
ifneq ($(SOAK_RUN),)
RUN_DIR := $(SOAK_ROOT)/$(SOAK_RUN)
COCOTB_TEST_MODULES := test_xlate_random,test_xlate_errors
COCOTB_TEST_FILTER := '\.test_xlate_random_|\.test_xlate_reset_under_traffic'
COCOTB_RESULTS_FILE := $(RUN_DIR)/results.xml
export TKV_XLATE_SEEDS := $(SOAK_SEED):1
export TKV_XLATE_LENGTH := $(LENGTH)
export TKV_XLATE_COUNTS := $(RUN_DIR)/counts.txt
endif

.PHONY: soak-xlate $(addprefix soak-,$(SOAK_RUNS))

soak-xlate: $(addprefix soak-,$(SOAK_RUNS))
	$(PYTHON) $(DV_DIR)/tb/tkv_xlate_soak.py $(BUILD) $(addprefix $(SOAK_ROOT)/,$(SOAK_RUNS))

# A failing seed must not stop the other seeds, so the run's status is left
# to the summary, which fails on any failed test or missing result
$(addprefix soak-,$(SOAK_RUNS)): soak-seed_%_x$(LENGTH): $(SIM_BUILD)/Vtop
	@test -n "$(filter $(BUILD),$(XLATE_BUILDS))" || { echo "soak-xlate runs the translation unit's builds only ($(XLATE_BUILDS))"; exit 1; }
	rm -rf $(SOAK_ROOT)/seed_$*_x$(LENGTH)
	mkdir -p $(SOAK_ROOT)/seed_$*_x$(LENGTH)
	-$(MAKE) --no-print-directory BUILD=$(BUILD) SOAK_RUN=seed_$*_x$(LENGTH) SOAK_SEED=$* LENGTH=$(LENGTH) sim \
	  > $(SOAK_ROOT)/seed_$*_x$(LENGTH)/sim.log 2>&1
ifneq ($(TKV_COVERAGE),0)
COMPILE_ARGS += --coverage-line
COCOTB_PLUSARGS += +verilator+coverage+file+$(RUN_DIR)/coverage.dat
endif
COMPILE_ARGS += $(shell $(BUILD_CONFIG) gflags $(BUILD))

# Build flags stamp
# The stamp is rewritten only when the flags differ from the last build's, so
# a change of this build's parameters in tkv_config.py rebuilds this build
# alone, and an unchanged build keeps its compiled model.
FLAGS_STAMP := $(SIM_BUILD)/compile_flags.txt
ifneq ($(file <$(FLAGS_STAMP)),$(strip $(COMPILE_ARGS)))
$(shell mkdir -p $(SIM_BUILD))
$(file >$(FLAGS_STAMP),$(strip $(COMPILE_ARGS)))
endif
CUSTOM_COMPILE_DEPS += $(FLAGS_STAMP)

COCOTB_PLUSARGS += $(shell $(BUILD_CONFIG) plusargs $(BUILD))
# The filter is quoted because cocotb passes it through a shell
BUILD_TESTS := $(shell $(BUILD_CONFIG) tests $(BUILD))
ifneq ($(BUILD_TESTS),)
COCOTB_TEST_FILTER ?= '$(BUILD_TESTS)'
endif

# Lean C++ builds keep the compile inside the time budget of CI. Set
# COMPILE_JOBS=1 when make -j runs several builds side by side. An empty
# COMPILE_JOBS leaves the compile to the job slots of the make above, as in
# CI, so that the compiles take no cores beyond those slots from the proofs
# and their wall-clock limits.
COMPILE_JOBS ?= 2
BUILD_ARGS += $(if $(COMPILE_JOBS),-j $(COMPILE_JOBS)) OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

export PYTHONPATH := $(DV_DIR)/tb:$(DV_DIR)/tests:$(DV_DIR)/model:$(PYTHONPATH)
export TKV_BUILD := $(BUILD)
export TKV_RESULTS := $(RUN_DIR)/targets.txt

include $(shell $(PYTHON) -m cocotb_tools.config --makefiles)/Makefile.sim

endif
