# Unit tests of tkv_bank_ram, tkv_fifo and tkv_rr_arb
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/bank_ram)

.PHONY: test

test:
	BUILD_DIR=$(BUILD_DIR) $(PYTHON) runner.py
