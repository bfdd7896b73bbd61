"""Builds the lookup pipeline harness in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import run_main  # noqa: E402

SOURCES = [
    "tkv_pkg.sv",
    "tkv_xlate_pkg.sv",
    "models/fakeregfile_64x64.sv",
    "models/fakeregfile_128x64.sv",
    "tkv_ram.sv",
    "tkv_xlate_ways.sv",
    "tkv_xlate_lookup.sv",
]


def main():
    return run_main("xlate_lookup", HERE, SOURCES, "tb_xlate_lookup", "test_xlate_lookup")


if __name__ == "__main__":
    sys.exit(main())
