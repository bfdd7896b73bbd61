# Unit tests of tkv_init
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/init)

.PHONY: test

test:
	TKV_UNIT_BUILD=$(BUILD_DIR) $(PYTHON) -m pytest -q -p no:cacheprovider test_init.py
