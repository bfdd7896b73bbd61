# Unit tests of tkv_xlate_regs and tkv_xlate_dir
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/xlate_regs)

.PHONY: test

test:
	TKV_UNIT_BUILD=$(BUILD_DIR) $(PYTHON) -m pytest -q -p no:cacheprovider test_xlate_regs.py
