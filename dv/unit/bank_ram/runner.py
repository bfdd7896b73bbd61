"""Builds the storage harness in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import RAM_SOURCES, run_main  # noqa: E402

# Only the modules under test, so that this test does not depend on other units
SOURCES = RAM_SOURCES + [
    "tkv_fifo.sv",
    "tkv_rr_arb.sv",
]


def main():
    return run_main("bank_ram", HERE, SOURCES, "tb_storage", "test_storage")


if __name__ == "__main__":
    sys.exit(main())
