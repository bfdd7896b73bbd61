# Unit tests of tkv_xlate_rsp
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/xlate_rsp)

.PHONY: test

test:
	BUILD_DIR=$(BUILD_DIR) $(PYTHON) runner.py
