"""Builds the walker harness in Verilator and runs its cocotb tests."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import ROOT, report, run_unit  # noqa: E402

SOURCES = [
    "tkv_pkg.sv",
    "models/fakeregfile_64x64.sv",
    "models/fakeregfile_128x64.sv",
    "tkv_ram.sv",
    "tkv_bank_ram.sv",
    "tkv_free_levels.sv",
    "tkv_refill_walker.sv",
    "../dv/unit/walker/tb_walker_unit.sv",
]


def main():
    build_dir = Path(os.environ.get("BUILD_DIR", ROOT / "build" / "unit" / "walker"))
    build_dir.mkdir(parents=True, exist_ok=True)
    rates = build_dir / "walker_refill_cycles.txt"
    rates.unlink(missing_ok=True)
    total, failed = run_unit(
        HERE,
        SOURCES,
        "tb_walker",
        "test_walker",
        build_dir,
        always=os.environ.get("REUSE_BUILD") is None,
        testcase=os.environ.get("TESTCASE") or None,
    )
    if rates.exists():
        print(rates.read_text(), end="")
    return report("walker", total, failed)


if __name__ == "__main__":
    sys.exit(main())
