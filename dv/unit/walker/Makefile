# Unit tests of tkv_refill_walker and tkv_free_levels
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/walker)

.PHONY: test

test:
	BUILD_DIR=$(BUILD_DIR) $(PYTHON) runner.py
