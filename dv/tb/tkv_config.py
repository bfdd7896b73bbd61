"""Build table of the top-level testbench, shared by the Makefile and the tests."""

from __future__ import annotations

import os
import sys
from dataclasses import dataclass, field

RSV_FIELD_W = 32


@dataclass(frozen=True)
class Build:
    name: str
    num_pages: int
    max_order: int
    num_streams: int
    tag_w: int = 8
    rsp_slots: int = 2
    num_rsv: int = 4
    reserved: tuple[tuple[int, int], ...] = ()
    random_init: bool = False
    # Scale of the random tests, in accepted requests
    random_ops: int = 1200
    reset_rounds: int = 3
    # Regular expression of the tests to run, empty for all of them
    tests: str = ""
    verilator_flags: tuple[str, ...] = field(default=())

    def packed(self, index: int) -> str:
        ranges = list(self.reserved) + [(0, 0)] * (self.num_rsv - len(self.reserved))
        value = 0
        for slot, entry in enumerate(ranges):
            value |= entry[index] << (RSV_FIELD_W * slot)
        # The quote is escaped because the flag passes through a shell
        return f"{RSV_FIELD_W * self.num_rsv}\\'h{value:x}"

    def gflags(self) -> list[str]:
        flags = [
            f"-GNUM_PAGES={self.num_pages}",
            f"-GMAX_ORDER={self.max_order}",
            f"-GNUM_STREAMS={self.num_streams}",
            f"-GTAG_W={self.tag_w}",
            f"-GRSP_SLOTS={self.rsp_slots}",
            f"-GNUM_RSV={self.num_rsv}",
        ]
        if self.reserved:
            flags.append(f"-GRSV_BASE={self.packed(0)}")
            flags.append(f"-GRSV_COUNT={self.packed(1)}")
        return flags + list(self.verilator_flags)


# Reserved ranges are unaligned on purpose, and some overlap or run past the pool
BUILDS = {
    # The full size simulates at about 1,000 cycles per second and spends
    # about 12,000 cycles in initialization, so CI runs only the tests whose
    # outcome depends on the size or on eight streams. Pass
    # COCOTB_TEST_FILTER=. to make test-default for every test.
    "default": Build(
        "default",
        num_pages=1 << 20,
        max_order=10,
        num_streams=8,
        random_ops=800,
        reset_rounds=1,
        tests="test_registers|test_batch_scattered|test_random_mixed|test_reset_under_traffic"
        "|test_alternating_alloc_free|test_frees_behind_batch|test_reg_reset_values|test_reg_watermark_thresholds|test_reg_error_log_overflow",
    ),
    "small": Build(
        "small",
        num_pages=1 << 12,
        max_order=4,
        num_streams=1,
        reserved=((5, 6), (1000, 37), (2047, 3), (4090, 20)),
    ),
    "mid": Build(
        "mid",
        num_pages=1 << 14,
        max_order=10,
        num_streams=4,
        reserved=((700, 300), (900, 1000), (8191, 2), (16000, 1000)),
    ),
    "xinit": Build(
        "xinit",
        num_pages=1 << 14,
        max_order=10,
        num_streams=4,
        reserved=((700, 300), (900, 1000), (8191, 2), (16000, 1000)),
        random_init=True,
        verilator_flags=("--x-initial", "unique", "--x-assign", "unique"),
        tests="test_registers|test_alloc_every_order|test_free_errors|test_free_meets_alloc_of_buddy"
        "|test_random_mixed|test_reset_under_traffic|test_reg_reset_values",
    ),
}


def current() -> Build:
    name = os.environ.get("TKV_BUILD")
    if name is None:
        raise RuntimeError("TKV_BUILD is not set, so the testbench does not know the build parameters")
    if name not in BUILDS:
        raise RuntimeError(f"unknown build {name!r}, expected one of {sorted(BUILDS)}")
    return BUILDS[name]


if __name__ == "__main__":
    # Makefile queries: tkv_config.py names | gflags BUILD | plusargs BUILD | tests BUILD
    query = sys.argv[1]
    if query == "names":
        print(" ".join(BUILDS))
    elif query == "gflags":
        print(" ".join(BUILDS[sys.argv[2]].gflags()))
    elif query == "tests":
        print(BUILDS[sys.argv[2]].tests)
    elif query == "plusargs":
        print("+verilator+rand+reset+2 +verilator+seed+7" if BUILDS[sys.argv[2]].random_init else "")
    else:
        raise SystemExit(f"unknown query {query!r}")
