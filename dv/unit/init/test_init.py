"""Unit test of the pool initializer against a greedy walk of the interface rule."""

from __future__ import annotations

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from tkv_model import BuddyModel  # noqa: E402

RSV_W = 32
RSV_MASK = (1 << RSV_W) - 1
NUM_RSV = 4
PAGE_W = 20
ORDER_W = 4

# The maps' busy rises CLEAR_BUSY_DELAY cycles after the clear pulse and stays
# up while they clear. The delay is the longest that the initializer allows
# for. i_idle stays low for DRAIN_CYCLES after the last block, so the test
# sees whether the initializer waits for both.
CLEAR_BUSY_DELAY = 4
CLEAR_BUSY_CYCLES = 40
DRAIN_CYCLES = 12
BUSY_SHARE = 0.3

# The initializer trusts i_idle from the eighth cycle after the last block,
# because the block reaches its map one cycle late and the idle flags come
# back through two registers. A re-run waits for five idle cycles in a row.
DRAIN_SETTLE = 7
IDLE_RUN = 5

# Cycles after a re-run's i_start in which the engine is still busy
BUSY_ENGINE_CYCLES = 30

# Watchdog, in cycles per walk step
STEP_CYCLES = 8


def greedy_pool(num_pages: int, max_order: int, ranges: list[tuple[int, int]]) -> list[tuple[int, int]]:
    """Maximal free blocks, walking up from page 0 as the interface describes."""
    live = [(base, base + count) for base, count in ranges if count]

    def covering_end(page: int) -> int | None:
        ends = [end for start, end in live if start <= page < end]
        return max(ends) if ends else None

    def clear(page: int, size: int) -> bool:
        return all(not (start < page + size and page < end) for start, end in live)

    blocks = []
    page = 0
    while page < num_pages:
        end = covering_end(page)
        if end is not None:
            page = end
            continue
        for order in range(max_order - 1, -1, -1):
            size = 1 << order
            if page % size == 0 and page + size <= num_pages and clear(page, size):
                blocks.append((page, order))
                page += size
                break
    return blocks


def range_sets(num_pages: int, seed: int) -> dict[str, list[tuple[int, int]]]:
    top = num_pages
    sets = {
        "none": [],
        "interface_example": [(5, 6)],
        "unaligned": [(3, 1), (100, 37), (1000, 1), (top // 2 - 1, 3)],
        "overlapping": [(64, 100), (100, 50), (120, 200), (319, 2)],
        "touching_chain": [(500, 10), (510, 5), (505, 20), (525, 1)],
        "empty": [(0, 0), (7, 0), (top - 1, 0), (8, 8)],
        "beyond_pool": [(top - 96, 1000), (top + 5, 10), (RSV_MASK - 0xFF, 0x200), (10, 0)],
        "past_32_bits": [(RSV_MASK, RSV_MASK), (top - 6, RSV_MASK)],
        "whole_pool": [(0, top)],
        "whole_pool_wide": [(0, RSV_MASK)],
        "whole_pool_halves": [(top // 2, top // 2), (0, top // 2)],
        "last_page_free": [(0, top - 1)],
    }
    rng = random.Random(seed)
    for index in range(6):
        ranges = []
        for _ in range(NUM_RSV):
            if rng.random() < 0.2:
                ranges.append((rng.randrange(top), 0))
            else:
                ranges.append((rng.randrange(top + 64), rng.choice([1, 2, 3, rng.randrange(1, 300)])))
        sets[f"random_{index}"] = ranges
    return sets


def pack(values: list[int]) -> int:
    word = 0
    for slot, value in enumerate(values):
        word |= (value & RSV_MASK) << (RSV_W * slot)
    return word


class InitBench:
    def __init__(self, dut, seed: int):
        self.dut = dut
        self.num_pages = int(os.environ["TKV_NUM_PAGES"])
        self.max_order = int(os.environ["TKV_MAX_ORDER"])
        self.rng = random.Random(seed)

    async def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_start.value = 0
        self.dut.i_busy.value = 0
        self.dut.i_idle.value = 0
        self.dut.i_rsv_base.value = 0
        self.dut.i_rsv_count.value = 0

    async def reset(self, ranges: list[tuple[int, int]], cycles: int = 4) -> None:
        """Reset the initializer with new reserved ranges on its inputs."""
        await FallingEdge(self.dut.i_clk)
        padded = list(ranges) + [(0, 0)] * (NUM_RSV - len(ranges))
        self.dut.i_rsv_base.value = pack([base for base, _ in padded])
        self.dut.i_rsv_count.value = pack([count for _, count in padded])
        self.dut.i_rst_n.value = 0
        self.dut.i_busy.value = 0
        self.dut.i_idle.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def drive_ranges(self, ranges: list[tuple[int, int]]) -> None:
        padded = list(ranges) + [(0, 0)] * (NUM_RSV - len(ranges))
        self.dut.i_rsv_base.value = pack([base for base, _ in padded])
        self.dut.i_rsv_count.value = pack([count for _, count in padded])

    async def change_ranges(self, schedule: list[tuple[int, list[tuple[int, int]]]]) -> list[int]:
        """Drive each range set in the falling edge of its cycle, counted from
        now, and return o_done as it was in each of those cycles."""
        done_seen = []
        cycle = 0
        for at, ranges in schedule:
            while cycle < at:
                await FallingEdge(self.dut.i_clk)
                cycle += 1
            self.drive_ranges(ranges)
            done_seen.append(int(self.dut.o_done.value))
        return done_seen

    async def sample(self) -> dict[str, int]:
        await ReadOnly()
        blk = int(self.dut.o_blk.value)
        return {
            "valid": (blk >> (ORDER_W + PAGE_W)) & 1,
            "order": (blk >> PAGE_W) & ((1 << ORDER_W) - 1),
            "block": blk & ((1 << PAGE_W) - 1),
            "clear": int(self.dut.o_clear.value),
            "done": int(self.dut.o_done.value),
        }

    async def build_pool(self, expected_count: int, abort_after: int | None = None) -> list[tuple[int, int]]:
        """Drive i_busy and i_idle as the maps would, and collect the emitted
        blocks until o_done, checking the sequencing rules on the way.

        Called in the middle of a cycle, before the inputs of that cycle are set."""
        dut = self.dut
        blocks: list[tuple[int, int]] = []
        clear_cycle = None
        idle_from = None
        limit = 200 + CLEAR_BUSY_CYCLES + STEP_CYCLES * (expected_count + self.num_pages // (1 << self.max_order) + 8)
        for cycle in range(limit):
            # Inputs of this cycle
            if clear_cycle is None:
                busy = 0
            elif cycle < clear_cycle + CLEAR_BUSY_DELAY:
                busy = 0
            elif cycle < clear_cycle + CLEAR_BUSY_DELAY + CLEAR_BUSY_CYCLES:
                busy = 1
            elif len(blocks) < expected_count:
                busy = int(self.rng.random() < BUSY_SHARE)
            else:
                busy = 0
            if idle_from is None and clear_cycle is not None and len(blocks) >= expected_count:
                idle_from = cycle + DRAIN_CYCLES
            # The engine is quiet before the clear, as it is after a reset
            idle = int(clear_cycle is None or (idle_from is not None and cycle >= idle_from))
            dut.i_busy.value = busy
            dut.i_idle.value = idle

            out = await self.sample()
            if out["clear"]:
                assert clear_cycle is None, "o_clear pulsed twice in one initialization"
                clear_cycle = cycle
            if out["valid"]:
                assert busy == 0, f"block emitted while i_busy was high, cycle {cycle}"
                assert clear_cycle is not None, "block emitted before the clear pulse"
                assert cycle >= clear_cycle + CLEAR_BUSY_DELAY + CLEAR_BUSY_CYCLES, "block emitted before the clear finished"
                blocks.append((out["block"] << out["order"], out["order"]))
                assert len(blocks) <= expected_count, f"more blocks than expected: {blocks[expected_count:]}"
            if out["done"]:
                assert idle, "o_done rose while i_idle was low"
                assert not out["valid"], "block emitted together with o_done"
                return blocks
            if abort_after is not None and len(blocks) >= abort_after:
                return blocks

            await FallingEdge(dut.i_clk)
        raise AssertionError(f"watchdog: o_done not raised within {limit} cycles, {len(blocks)} blocks seen")


def expected_pool(bench: InitBench, ranges: list[tuple[int, int]]) -> list[tuple[int, int]]:
    greedy = greedy_pool(bench.num_pages, bench.max_order, ranges)
    model = BuddyModel(bench.num_pages, bench.max_order, ranges).initial_blocks
    assert greedy == model, "greedy walk and reference model disagree on the initial pool"
    return greedy


def compare(name: str, got: list[tuple[int, int]], want: list[tuple[int, int]]) -> None:
    if got != want:
        first = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
        raise AssertionError(
            f"{name}: {len(got)} blocks emitted, {len(want)} expected, first difference at entry {first}: "
            f"got {got[first:first + 3]}, expected {want[first:first + 3]}"
        )


@cocotb.test()
async def test_range_sets(dut):
    """Every range set after its own reset, compared block by block."""
    bench = InitBench(dut, seed=11)
    await bench.start()
    for name, ranges in range_sets(bench.num_pages, seed=23).items():
        want = expected_pool(bench, ranges)
        await bench.reset(ranges)
        got = await bench.build_pool(len(want))
        compare(name, got, want)
        dut._log.info("%s: %d blocks", name, len(got))


@cocotb.test()
async def test_interface_example(dut):
    """The worked example of the interface text, at MAX_ORDER 4."""
    bench = InitBench(dut, seed=5)
    await bench.start()
    ranges = [(5, 6)]
    want = expected_pool(bench, ranges)
    if bench.max_order == 4:
        head = [(0, 2), (4, 0), (11, 0), (12, 2), (16, 3), (24, 3)]
        assert want[: len(head)] == head, "greedy walk does not reproduce the interface example"
    await bench.reset(ranges)
    compare("interface_example", await bench.build_pool(len(want)), want)


@cocotb.test()
async def test_rerun(dut):
    """i_start after completion clears again and rebuilds the same pool."""
    bench = InitBench(dut, seed=7)
    await bench.start()
    ranges = [(3, 1), (700, 90), (680, 30)]
    want = expected_pool(bench, ranges)
    await bench.reset(ranges)
    compare("first run", await bench.build_pool(len(want)), want)

    for _ in range(5):
        await FallingEdge(dut.i_clk)
    dut.i_start.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    out = await bench.sample()
    assert not out["done"], "o_done still high after i_start"
    await FallingEdge(dut.i_clk)

    # Requests still in the engine keep the clear back, and so does an idle
    # flag that drops again before it has settled
    for cycle in range(BUSY_ENGINE_CYCLES):
        dut.i_idle.value = int(cycle % 4 == 3)
        out = await bench.sample()
        assert not out["clear"], f"o_clear pulsed {cycle} cycles after i_start with the engine busy"
        assert not out["done"], "o_done rose before the rebuild"
        await FallingEdge(dut.i_clk)
    compare("second run", await bench.build_pool(len(want)), want)


@cocotb.test()
async def test_reset_mid_walk(dut):
    """A reset in the middle of the walk starts over from page 0."""
    bench = InitBench(dut, seed=9)
    await bench.start()
    ranges = [(33, 2), (1001, 17)]
    want = expected_pool(bench, ranges)
    await bench.reset(ranges)
    partial = await bench.build_pool(len(want), abort_after=len(want) // 2)
    assert partial == want[: len(partial)], "partial walk differs from the expected prefix"

    ranges = [(0, 1), (2000, 50)]
    want = expected_pool(bench, ranges)
    await bench.reset(ranges, cycles=2)
    compare("after reset", await bench.build_pool(len(want)), want)


@cocotb.test()
async def test_rerun_mid_walk(dut):
    """i_start during the clear and again in the middle of the walk starts over
    from page 0, with the held block dropped."""
    bench = InitBench(dut, seed=13)
    await bench.start()
    ranges = [(9, 3), (300, 77), (290, 20), (bench.num_pages - 5, 100)]
    want = expected_pool(bench, ranges)
    await bench.reset(ranges)
    partial = await bench.build_pool(len(want), abort_after=len(want) // 3)
    assert partial == want[: len(partial)], "partial walk differs from the expected prefix"
    await FallingEdge(dut.i_clk)

    for abort in ("walk", "clear"):
        dut.i_start.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_start.value = 0
        for _ in range(3):
            out = await bench.sample()
            assert not out["valid"], f"block emitted after i_start in the {abort}"
            await FallingEdge(dut.i_clk)
        if abort == "walk":
            # Start again before the clear has finished
            dut.i_idle.value = 1
            for cycle in range(12):
                dut.i_busy.value = int(cycle >= 8)
                await FallingEdge(dut.i_clk)
    compare("after re-runs", await bench.build_pool(len(want)), want)


@cocotb.test()
async def test_ranges_held_per_run(dut):
    """Range inputs that change during a run, in its clear and in its walk, do
    not reach it. The run after reset builds the pool of the ranges at reset, and
    a re-run that of the ranges in its i_start cycle."""
    bench = InitBench(dut, seed=19)
    await bench.start()
    first = [(9, 3), (300, 77)]
    second = [(0, 1), (2000, 50), (bench.num_pages - 5, 100)]
    third = [(100, 1000)]
    want_first = expected_pool(bench, first)
    want_second = expected_pool(bench, second)
    assert want_first != want_second and want_second != expected_pool(bench, third)

    await bench.reset(first)
    changes = cocotb.start_soon(bench.change_ranges([(2, third), (50, second)]))
    compare("run after reset", await bench.build_pool(len(want_first)), want_first)
    done_seen = await changes
    assert done_seen == [0, 0], f"o_done was {done_seen} at the range changes, which must fall inside the run"

    for _ in range(5):
        await FallingEdge(dut.i_clk)
    dut.i_start.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    changes = cocotb.start_soon(bench.change_ranges([(0, third), (3, first), (60, third)]))
    compare("re-run", await bench.build_pool(len(want_second)), want_second)
    done_seen = await changes
    assert done_seen == [0, 0, 0], f"o_done was {done_seen} at the range changes, which must fall inside the run"


@cocotb.test()
async def test_settle_counts(dut):
    """With i_idle high throughout, the drain still waits out its seven
    cycles after the last block, and a re-run clears two cycles after the
    fifth idle cycle in a row."""
    bench = InitBench(dut, seed=17)
    await bench.start()
    ranges = [(40, 3)]
    want = expected_pool(bench, ranges)
    for run in ("reset", "rerun"):
        if run == "reset":
            await bench.reset(ranges)
        else:
            dut.i_start.value = 1
            await FallingEdge(dut.i_clk)
            dut.i_start.value = 0
            write = 0
            idle_from = 3
            clear_cycle = None
            for cycle in range(1, 40):
                dut.i_idle.value = int(cycle >= idle_from)
                out = await bench.sample()
                if out["clear"]:
                    clear_cycle = cycle
                    break
                await FallingEdge(dut.i_clk)
            assert clear_cycle is not None, "no clear pulse after the re-run"
            fifth = idle_from + IDLE_RUN - 1
            assert clear_cycle == fifth + 2, (
                f"clear pulse {clear_cycle - write} cycles after i_start, expected two after the fifth idle cycle ({fifth})"
            )
            await FallingEdge(dut.i_clk)

        blocks = []
        last_block = None
        done_cycle = None
        for cycle in range(200 + CLEAR_BUSY_CYCLES + STEP_CYCLES * (len(want) + 8)):
            dut.i_busy.value = 0
            dut.i_idle.value = 1
            out = await bench.sample()
            if out["valid"]:
                blocks.append((out["block"] << out["order"], out["order"]))
                last_block = cycle
            if out["done"]:
                done_cycle = cycle
                break
            await FallingEdge(dut.i_clk)
        compare(run, blocks, want)
        assert done_cycle is not None, f"{run}: o_done never rose"
        assert done_cycle - last_block == DRAIN_SETTLE + 2, (
            f"{run}: o_done rose {done_cycle - last_block} cycles after the last block, expected {DRAIN_SETTLE + 2}"
        )
        await FallingEdge(dut.i_clk)


# Runner

COCOTB_TESTS = 7

BUILDS = [
    pytest.param(1 << 12, 4, id="p4096_o4"),
    pytest.param(1 << 12, 10, id="p4096_o10"),
    pytest.param(1 << 20, 10, id="p1m_o10"),
]


@pytest.mark.parametrize("num_pages,max_order", BUILDS)
def test_init_unit(num_pages: int, max_order: int) -> None:
    from cocotb_tools import runner as cocotb_runner

    # The machines are shared, so the C++ build stays at two jobs
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

    build_root = Path(os.environ.get("TKV_UNIT_BUILD", REPO / "build" / "unit"))
    build_dir = build_root / "init" / f"p{num_pages}_o{max_order}"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[REPO / "rtl" / "tkv_pkg.sv", REPO / "rtl" / "tkv_init.sv"],
        hdl_toplevel="tkv_init",
        parameters={"NUM_PAGES": num_pages, "MAX_ORDER": max_order, "NUM_RSV": NUM_RSV},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"],
        build_dir=build_dir,
        always=False,
    )
    sim.test(
        test_module="test_init",
        hdl_toplevel="tkv_init",
        build_dir=build_dir,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+17"],
        extra_env={"TKV_NUM_PAGES": str(num_pages), "TKV_MAX_ORDER": str(max_order)},
        results_xml=str(build_dir / "results.xml"),
        seed=1,
    )
    from cocotb_tools.check_results import get_results

    total, failed = get_results(build_dir / "results.xml")
    assert total == COCOTB_TESTS, f"{total} cocotb tests ran, {COCOTB_TESTS} expected"
    assert failed == 0, f"{failed} cocotb tests failed"
