"""Build table of the top-level testbench, shared by the Makefile and the tests."""

from __future__ import annotations

import os
import sys
from dataclasses import dataclass, field

RSV_FIELD_W = 32


def default_rsp_slots(num_streams: int) -> int:
    """Default RSP_SLOTS of the interface, max(2, ceil(6 / NUM_STREAMS))."""
    return max(2, -(-6 // num_streams))


@dataclass(frozen=True)
class Build:
    name: str
    num_pages: int
    max_order: int
    num_streams: int
    tag_w: int = 8
    # 0 takes the default, which follows NUM_STREAMS
    rsp_slots: int = 0
    num_rsv: int = 4
    reserved: tuple[tuple[int, int], ...] = ()
    random_init: bool = False
    # Scale of the random tests, in accepted requests
    random_ops: int = 1200
    reset_rounds: int = 3
    # Regular expression of the tests to run, empty for all of them
    tests: str = ""
    verilator_flags: tuple[str, ...] = field(default=())
    # Sweep builds run outside CI
    sweep: bool = False

    def __post_init__(self) -> None:
        if not self.rsp_slots:
            object.__setattr__(self, "rsp_slots", default_rsp_slots(self.num_streams))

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
        "|test_alternating_alloc_free|test_frees_behind_batch|test_frees_back_to_back_all_streams"
        "|test_queue_tail_pair_merge|test_batch_not_starved|test_whole_pool_top_order|test_free_held_behind_refilling_allocations"
        "|test_reg_reset_values|test_reg_watermark_thresholds|test_reg_error_log_overflow|test_reg_reinit_under_traffic"
        "|test_reinit_with_decode_error_in_write_cycle",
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
        "|test_random_mixed|test_reset_under_traffic|test_reg_reset_values"
        "|test_reset_on_acceptance|test_reset_on_decode_error|test_reset_lengths_init_time",
    ),
    # Fewest orders with the most streams, so merges chain through short maps
    "chain": Build(
        "chain",
        num_pages=1 << 12,
        max_order=4,
        num_streams=8,
        tests="test_registers|test_double_free_back_to_back|test_free_meets_alloc_of_buddy|test_frees_back_to_back_all_streams"
        "|test_random_mixed|test_alternating_alloc_free|test_queue_tail_pair_merge|test_full_pool_free_then_alloc"
        "|test_batch_not_starved|test_chained_frees|test_free_wrong_order_pair|test_batch_heavy_throughput"
        "|test_reset_under_full_traffic|test_whole_pool_top_order|test_lone_stream_back_to_back|test_refill_under_frees"
        "|test_response_slots|test_reset_at_every_age|test_free_behind_waiting_batch|test_alloc_among_free_flood"
        "|test_batch_refused_behind_higher_batch"
        "|test_port_reinit_time|test_port_turn_among_free_flood|test_port_hold_stops_probing_frees|test_port_lone_repeat"
        "|test_port_rules_exercised|test_port_reinit_behind_requests"
        "|test_longest_free_chain|test_reset_on_decode_error|test_status_idle_after_acceptance|test_free_behind_refill_wait|test_free_behind_long_refill|test_free_behind_spilled_refill"
        "|test_batch_behind_queue_filling_free|test_alloc_among_evicting_frees|test_free_behind_alloc_among_evicting_frees"
        "|test_refill_behind_early_frees|test_refill_wait_grows"
        "|test_reinit_turn_fairness|test_reinit_turn_among_free_flood",
    ),
    # Reserved ranges at the edges: empty, on a block boundary, overlapping,
    # one page, the last page, past the pool, and a sum past 2^32
    "edge": Build(
        "edge",
        num_pages=1 << 13,
        max_order=7,
        num_streams=3,
        tag_w=16,
        rsp_slots=4,
        num_rsv=8,
        reserved=((0, 0), (64, 64), (127, 2), (1000, 1), (4096, 0), (8191, 1), (0xFFFF_FFF0, 0x20), (9000, 5)),
        tests="test_registers|test_alloc_every_order|test_batch_capacity|test_free_errors|test_free_below_queue_head"
        "|test_response_slots|test_random_mixed|test_batch_fails_after_partial_find|test_free_wrong_order_pair"
        "|test_lone_stream_back_to_back|test_reserved_pool|test_batch_not_starved|test_batch_heavy_throughput"
        "|test_lone_batch_in_spare_room|test_batch_refused_behind_higher_batch|test_reinit_with_decode_error_in_write_cycle",
    ),
    # One stream with one response slot and one tag bit. Carving tests need
    # 32 blocks of the top order, so the pool is 2^14 pages.
    "narrow": Build(
        "narrow",
        num_pages=1 << 14,
        max_order=10,
        num_streams=1,
        tag_w=1,
        rsp_slots=1,
        num_rsv=1,
        tests="test_registers|test_alloc_every_order|test_batch_full|test_double_free_back_to_back|test_response_slots"
        "|test_random_mixed|test_reset_under_traffic|test_lone_stream_back_to_back|test_whole_pool_top_order"
        "|test_lone_stream_slots_full",
    ),
    # The whole pool reserved, so nothing can ever be allocated
    "nopool": Build(
        "nopool",
        num_pages=1 << 12,
        max_order=4,
        num_streams=2,
        num_rsv=1,
        reserved=((0, 1 << 12),),
        tests="test_registers|test_bad_request|test_reserved_pool|test_random_mixed|test_reset_under_traffic",
    ),
}

# Corners of the parameter ranges, run by make -C dv sweep. A pool of more
# than 8,192 top-order blocks takes too long to drain and free whole, so it
# runs the tests that do neither. At 2^20 pages and MAX_ORDER 4 every reset
# builds 131,072 blocks, about six minutes of simulation, so that build runs
# test_random_mixed alone, and the other builds cover resets under traffic.
# test_full_pool_free_then_alloc is the only test that measures the delay of
# an allocation by a free. The 2^20-page builds take longest and come first,
# so make -j starts them first.
SWEEP_TESTS = (
    "test_registers|test_alloc_every_order|test_batch_full|test_free_errors|test_chained_frees"
    "|test_whole_pool_top_order|test_random_mixed|test_reset_under_traffic|test_lone_stream_back_to_back"
    "|test_full_pool_free_then_alloc"
)
SWEEP_TESTS_LARGE = "test_registers|test_alloc_every_order|test_random_mixed|test_reset_under_traffic"
SWEEP_TESTS_HUGE = "test_random_mixed"
for _pages in (20, 16, 12):
    for _orders in (4, 7, 10):
        for _streams in (1, 5, 8):
            _name = f"sweep_p{_pages}_o{_orders}_s{_streams}"
            _blocks = (1 << _pages) >> (_orders - 1)
            _tests = SWEEP_TESTS_HUGE if _blocks > 65536 else SWEEP_TESTS_LARGE if _blocks > 8192 else SWEEP_TESTS
            BUILDS[_name] = Build(
                _name,
                num_pages=1 << _pages,
                max_order=_orders,
                num_streams=_streams,
                random_ops=400 if _pages == 20 else 800,
                reset_rounds=1,
                tests=_tests,
                sweep=True,
            )


def current() -> Build:
    name = os.environ.get("TKV_BUILD")
    if name is None:
        raise RuntimeError("TKV_BUILD is not set, so the testbench does not know the build parameters")
    if name not in BUILDS:
        raise RuntimeError(f"unknown build {name!r}, expected one of {sorted(BUILDS)}")
    return BUILDS[name]


if __name__ == "__main__":
    # Makefile queries: tkv_config.py names | sweep-names | gflags BUILD | plusargs BUILD | tests BUILD
    query = sys.argv[1]
    if query == "names":
        print(" ".join(name for name, build in BUILDS.items() if not build.sweep))
    elif query == "sweep-names":
        print(" ".join(name for name, build in BUILDS.items() if build.sweep))
    elif query == "gflags":
        print(" ".join(BUILDS[sys.argv[2]].gflags()))
    elif query == "tests":
        print(BUILDS[sys.argv[2]].tests)
    elif query == "plusargs":
        print("+verilator+rand+reset+2 +verilator+seed+7" if BUILDS[sys.argv[2]].random_init else "")
    else:
        raise SystemExit(f"unknown query {query!r}")
