"""Builds the issue unit harness in Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import run_main  # noqa: E402

SOURCES = [
    "tkv_pkg.sv",
    "tkv_split_plan.sv",
    "tkv_issue_count.sv",
    "tkv_issue.sv",
]


def main():
    return run_main("issue", HERE, SOURCES, "tb_issue", "test_issue")


if __name__ == "__main__":
    sys.exit(main())
