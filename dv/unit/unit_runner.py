"""Verilator build and cocotb run shared by the unit test runners."""

import os
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"

# Package, macro models and RAM wrappers, which every RAM-backed unit reads first
RAM_SOURCES = [
    "tkv_pkg.sv",
    "models/fakeregfile_64x64.sv",
    "models/fakeregfile_128x64.sv",
    "tkv_ram.sv",
    "tkv_bank_ram.sv",
]

# Random initial state and assertions in every unit build
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O2"]
PLUSARGS = ["+verilator+rand+reset+2", "+verilator+seed+7"]


def run_unit(here, sources, toplevel, test_module, build_dir, always=True, testcase=None):
    """Build the harness and run its tests. Returns (total, failed)."""
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[RTL / source for source in sources] + [here / f"{toplevel}.sv"],
        build_args=BUILD_ARGS,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        always=always,
    )
    results = sim.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        test_dir=build_dir,
        extra_env={"PYTHONPATH": os.pathsep.join(filter(None, [str(here), os.environ.get("PYTHONPATH")]))},
        build_dir=build_dir,
        seed=1,
        testcase=testcase,
        plusargs=PLUSARGS,
        results_xml=str(build_dir / "results.xml"),
    )
    return get_results(results)


def report(name, total, failed):
    """Print the outcome and return the exit code. No test run is a failure."""
    if total == 0 or failed:
        print(f"{name} unit tests: {failed} of {total} failed")
        return 1
    print(f"{name} unit tests: all {total} passed")
    return 0


def run_main(name, here, sources, toplevel, test_module, log_name=None):
    """Run one unit's tests as its runner script does, and return the exit code.

    BUILD_DIR sets the build folder, REUSE_BUILD skips the rebuild and TESTCASE
    picks one test. A log file that the tests write into the build folder is
    printed after the run.
    """
    build_dir = Path(os.environ.get("BUILD_DIR", ROOT / "build" / "unit" / name))
    build_dir.mkdir(parents=True, exist_ok=True)
    log = build_dir / log_name if log_name else None
    if log is not None:
        log.unlink(missing_ok=True)
    total, failed = run_unit(
        here,
        sources,
        toplevel,
        test_module,
        build_dir,
        always=os.environ.get("REUSE_BUILD") is None,
        testcase=os.environ.get("TESTCASE") or None,
    )
    if log is not None and log.exists():
        print(log.read_text(), end="")
    return report(name, total, failed)
