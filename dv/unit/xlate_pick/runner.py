"""Builds the pick harness in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import run_main  # noqa: E402

SOURCES = [
    "tkv_xlate_pkg.sv",
    "tkv_fifo.sv",
    "tkv_rr_arb.sv",
    "tkv_xlate_front.sv",
    "tkv_xlate_inval.sv",
]


def main():
    return run_main("xlate_pick", HERE, SOURCES, "tb_xlate_pick", "test_xlate_pick")


if __name__ == "__main__":
    sys.exit(main())
