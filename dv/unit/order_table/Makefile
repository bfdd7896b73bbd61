# Unit tests of tkv_order_table
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/order_table)

.PHONY: test

test:
	TKV_UNIT_BUILD=$(BUILD_DIR) $(PYTHON) -m pytest -q -p no:cacheprovider test_order_table.py
