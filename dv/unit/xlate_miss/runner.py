"""Builds the miss unit harness in Verilator at two builds and runs its cocotb tests."""

import os
import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.check_results import get_results

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_runner import BUILD_ARGS, PLUSARGS, ROOT, RTL, report  # noqa: E402

SOURCES = [
    "tkv_pkg.sv",
    "tkv_xlate_pkg.sv",
    "tkv_fifo.sv",
    "tkv_xlate_unissued.sv",
    "tkv_xlate_miss.sv",
]

# The default build, and a small one where the unissued queue fills and wraps
BUILDS = {
    "default": {},
    "small": {"NUM_PORTS": 2, "RSP_DEPTH": 4, "NUM_MSHR": 2, "SEQ_W": 4, "BLOCK_W": 8, "ADDR_W": 32, "GEN_W": 2},
}


def main():
    build_root = Path(os.environ.get("BUILD_DIR", ROOT / "build" / "unit" / "xlate_miss"))
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    total = failed = 0
    for name, parameters in BUILDS.items():
        build_dir = build_root / name
        build_dir.mkdir(parents=True, exist_ok=True)
        sim = cocotb_runner.get_runner("verilator")
        sim.build(
            sources=[RTL / source for source in SOURCES] + [HERE / "tb_xlate_miss.sv"],
            build_args=BUILD_ARGS,
            hdl_toplevel="tb_xlate_miss",
            build_dir=build_dir,
            parameters=parameters,
            always=os.environ.get("REUSE_BUILD") is None,
        )
        results = sim.test(
            test_module="test_xlate_miss",
            hdl_toplevel="tb_xlate_miss",
            test_dir=build_dir,
            extra_env={
                "PYTHONPATH": os.pathsep.join(filter(None, [str(HERE), os.environ.get("PYTHONPATH")])),
                "XLATE_MISS_BUILD": ",".join(f"{key}={value}" for key, value in parameters.items()),
            },
            build_dir=build_dir,
            seed=1,
            testcase=os.environ.get("TESTCASE") or None,
            plusargs=PLUSARGS,
            results_xml=str(build_dir / "results.xml"),
        )
        build_total, build_failed = get_results(results)
        total += build_total
        failed += build_failed
    return report("xlate_miss", total, failed)


if __name__ == "__main__":
    sys.exit(main())
