"""Builds the response entry harness in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import run_main  # noqa: E402

SOURCES = [
    "tkv_xlate_pkg.sv",
    "tkv_xlate_rsp.sv",
]


def main():
    return run_main("xlate_rsp", HERE, SOURCES, "tb_xlate_rsp", "test_xlate_rsp")


if __name__ == "__main__":
    sys.exit(main())
