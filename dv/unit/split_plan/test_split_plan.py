"""Build and run the split unit tests on Verilator at the smallest and largest order counts."""

from __future__ import annotations

import os
import sys
from pathlib import Path

import pytest

import cocotb_tools.runner as runner_module
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("TKV_UNIT_BUILD", REPO / "build" / "split"))

# The runner hands sys.path to the simulator as its PYTHONPATH
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

SOURCES = [
    REPO / "rtl" / "tkv_pkg.sv",
    REPO / "rtl" / "tkv_split_plan.sv",
    REPO / "rtl" / "tkv_split_engine.sv",
    HERE / "tb_split.sv",
]

CONFIGS = {
    "mo4": {"NUM_PAGES": 1 << 12, "MAX_ORDER": 4},
    "mo10": {"NUM_PAGES": 1 << 20, "MAX_ORDER": 10},
}


@pytest.mark.parametrize("name", sorted(CONFIGS))
def test_split(name: str) -> None:
    params = CONFIGS[name]
    build_dir = BUILD / name
    runner_module.MAX_PARALLEL_BUILD_JOBS = 2
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel="tb_split",
        parameters=params,
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-Wno-fatal",
            "-CFLAGS",
            "-O1",
        ],
        build_dir=build_dir,
    )
    runner.test(
        test_module="split_tests",
        hdl_toplevel="tb_split",
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=["+verilator+rand+reset+2"],
        extra_env={
            "TKV_MAX_ORDER": str(params["MAX_ORDER"]),
            "TKV_NUM_PAGES": str(params["NUM_PAGES"]),
        },
    )
