"""Build table of the translation unit's top-level testbench, shared by the Makefile and the tests."""

from __future__ import annotations

import os
import sys
from dataclasses import dataclass, field

from tkv_xlate_model import Params

# Response entries that one port needs to be accepted in every cycle
THROUGHPUT_RSP_DEPTH = 6


@dataclass(frozen=True)
class XlateBuild:
    name: str
    params: Params
    random_init: bool = False
    # Scale of the random tests, in accepted lookups
    random_lookups: int = 3000
    reset_rounds: int = 3
    # Regular expression of the tests to run, empty for all of them
    tests: str = ""
    verilator_flags: tuple[str, ...] = field(default=())

    def gflags(self) -> list[str]:
        p = self.params
        flags = [
            f"-GNUM_PORTS={p.num_ports}",
            f"-GTAG_W={p.tag_w}",
            f"-GSEQ_W={p.seq_w}",
            f"-GBLOCK_W={p.block_w}",
            f"-GTLB_SETS={p.tlb_sets}",
            f"-GTLB_WAYS={p.tlb_ways}",
            f"-GNUM_MSHR={p.num_mshr}",
            f"-GRSP_DEPTH={p.rsp_depth}",
            f"-GADDR_W={p.addr_w}",
            f"-GGEN_W={p.gen_w}",
        ]
        return flags + list(self.verilator_flags)


BUILDS = {
    "xl_default": XlateBuild("xl_default", Params()),
    # One port with the smallest TLB, the fewest MSHRs and the shallowest
    # response entries, so every queue fills
    "xl_small": XlateBuild(
        "xl_small",
        Params(num_ports=1, tlb_sets=16, tlb_ways=2, num_mshr=2, rsp_depth=4, gen_w=2, seq_w=4, block_w=8, addr_w=32),
    ),
    "xl_mid": XlateBuild(
        "xl_mid",
        Params(num_ports=4, tag_w=5, seq_w=6, block_w=12, tlb_sets=32, tlb_ways=2, num_mshr=16, rsp_depth=12, addr_w=48, gen_w=3),
    ),
    # The default build from random initial state
    "xl_xinit": XlateBuild(
        "xl_xinit",
        Params(),
        random_init=True,
        random_lookups=1500,
        reset_rounds=2,
        verilator_flags=("--x-initial", "unique", "--x-assign", "unique"),
        tests="test_xlate_registers|test_xlate_reset_values|test_xlate_random_mixed|test_xlate_reset_under_traffic"
        "|test_xlate_first_miss_and_hit",
    ),
    # The top of every range, where a way word needs two RAMs side by side
    "xl_wide": XlateBuild(
        "xl_wide",
        Params(num_ports=8, tag_w=16, seq_w=10, block_w=20, tlb_sets=256, tlb_ways=4, num_mshr=16, rsp_depth=16, addr_w=48, gen_w=4),
        random_lookups=1500,
        reset_rounds=2,
        tests="test_xlate_registers|test_xlate_reset_values|test_xlate_statuses|test_xlate_random_mixed"
        "|test_xlate_table_wraps_address_space|test_xlate_fill_keeps_the_way_of_its_pair|test_xlate_x2"
        "|test_xlate_throughput_all_ports|test_xlate_hit_latency_every_port|test_xlate_reset_under_traffic",
    ),
}


def current() -> XlateBuild:
    name = os.environ.get("TKV_BUILD")
    if name is None:
        raise RuntimeError("TKV_BUILD is not set, so the testbench does not know the build parameters")
    if name not in BUILDS:
        raise RuntimeError(f"unknown translation unit build {name!r}, expected one of {sorted(BUILDS)}")
    return BUILDS[name]


if __name__ == "__main__":
    # Makefile queries: tkv_xlate_config.py names | gflags BUILD | plusargs BUILD | tests BUILD
    query = sys.argv[1]
    if query == "names":
        print(" ".join(BUILDS))
    elif query == "gflags":
        print(" ".join(BUILDS[sys.argv[2]].gflags()))
    elif query == "tests":
        print(BUILDS[sys.argv[2]].tests)
    elif query == "plusargs":
        print("+verilator+rand+reset+2 +verilator+seed+11" if BUILDS[sys.argv[2]].random_init else "")
    else:
        raise SystemExit(f"unknown query {query!r}")
