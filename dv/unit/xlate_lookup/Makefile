# Unit tests of tkv_xlate_lookup
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/xlate_lookup)

.PHONY: test

test:
	BUILD_DIR=$(BUILD_DIR) $(PYTHON) runner.py
