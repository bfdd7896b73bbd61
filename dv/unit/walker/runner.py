"""Builds the walker harness in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import RAM_SOURCES, run_main  # noqa: E402

SOURCES = RAM_SOURCES + [
    "tkv_free_levels.sv",
    "tkv_refill_walker.sv",
    "../dv/unit/walker/tb_walker_unit.sv",
]


def main():
    return run_main("walker", HERE, SOURCES, "tb_walker", "test_walker", log_name="walker_refill_cycles.txt")


if __name__ == "__main__":
    sys.exit(main())
