# Unit tests of tkv_regs
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/regs)

.PHONY: test

test:
	TKV_UNIT_BUILD=$(BUILD_DIR) $(PYTHON) -m pytest -q -p no:cacheprovider test_regs.py
