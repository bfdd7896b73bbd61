# Unit tests of tkv_split_plan and tkv_split_engine
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/split_plan)

.PHONY: test

test:
	TKV_UNIT_BUILD=$(BUILD_DIR) $(PYTHON) -m pytest -q -p no:cacheprovider test_split_plan.py
