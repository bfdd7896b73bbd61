"""Builds the free map harness in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import RAM_SOURCES, run_main  # noqa: E402

SOURCES = RAM_SOURCES + [
    "tkv_free_queue.sv",
    "tkv_free_pending.sv",
    "tkv_free_levels.sv",
    "tkv_refill_walker.sv",
    "tkv_free_probe.sv",
    "tkv_free_map.sv",
]


def main():
    return run_main("free_map", HERE, SOURCES, "tb_free_map", "test_free_map", log_name="refill_cycles.txt")


if __name__ == "__main__":
    sys.exit(main())
