"""Builds the free map harness in Verilator and runs its cocotb tests."""

import os
import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"

SOURCES = [
    "tkv_pkg.sv",
    "models/fakeram7_128x64.sv",
    "models/fakeram_256x64.sv",
    "models/fakeregfile_64x64.sv",
    "tkv_ram.sv",
    "tkv_bank_ram.sv",
    "tkv_free_queue.sv",
    "tkv_free_levels.sv",
    "tkv_refill_walker.sv",
    "tkv_free_map.sv",
]


def main():
    build_dir = Path(os.environ.get("BUILD_DIR", ROOT / "build" / "unit" / "free_map"))
    build_dir.mkdir(parents=True, exist_ok=True)
    (build_dir / "refill_cycles.txt").unlink(missing_ok=True)
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[RTL / name for name in SOURCES] + [HERE / "tb_free_map.sv"],
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-O2",
        ],
        hdl_toplevel="tb_free_map",
        build_dir=build_dir,
        always=os.environ.get("REUSE_BUILD") is None,
    )
    results = sim.test(
        test_module="test_free_map",
        hdl_toplevel="tb_free_map",
        test_dir=build_dir,
        extra_env={"PYTHONPATH": os.pathsep.join(filter(None, [str(HERE), os.environ.get("PYTHONPATH")]))},
        build_dir=build_dir,
        seed=1,
        testcase=os.environ.get("TESTCASE") or None,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        results_xml=str(build_dir / "results.xml"),
    )
    total, failed = get_results(results)
    refill = build_dir / "refill_cycles.txt"
    if refill.exists():
        print(refill.read_text(), end="")
    if total == 0 or failed:
        print(f"free_map unit tests: {failed} of {total} failed")
        return 1
    print(f"free_map unit tests: all {total} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
