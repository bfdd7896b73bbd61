# Unit tests of the translation unit's port front end and invalidation control
PYTHON ?= python3
BUILD_DIR ?= $(abspath $(CURDIR)/../../../build/unit/xlate_pick)

.PHONY: test

test:
	BUILD_DIR=$(BUILD_DIR) $(PYTHON) runner.py
