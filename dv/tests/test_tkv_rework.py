"""Resets, rebuilds, refills and merge chains that meet requests in flight."""

from __future__ import annotations

import random
from collections import Counter
from dataclasses import dataclass
from typing import Callable, Optional

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tkv_apb import RegisterPort, Transfer
from tkv_env import (
    ADDR_STATUS,
    BATCH_MAX,
    COUNT_W,
    INIT_REINIT_CYCLES,
    INIT_STEP_CYCLES,
    OP_W,
    ORDER_W,
    REQ_PAGE_W,
    STATUS_IDLE,
    STATUS_INIT_BUSY,
    Env,
    Request,
    TestbenchError,
    Ticket,
    init_clear_cycles,
    init_walk,
    mask,
    tkv_test,
)
from tkv_helpers import lane, make_live, make_region, timeline, usable_region
from tkv_model import BuddyModel, Op, Status
from tkv_targets import (
    ANY,
    ALLOC_BOUND,
    DELAY_BOUND,
    MAP_DRAIN,
    add_known_misses,
    free_bound,
    leaf_word_refill,
    level1_word_refill,
    turn_hold_bound,
)
from tkv_traffic import RandomTraffic, drain_pool, leaf_word_pool, top_blocks

ADDR_CTRL = 0x00C
ADDR_IRQ_STATUS = 0x010
ADDR_ERR_LEVEL = 0x020
ADDR_ERR_POP = 0x030
ADDR_RSV_BASE = 0x040
ADDR_RSV_COUNT = 0x060
CTRL_REINIT = 1 << 0
IRQ_ERROR = 1 << 0
IRQ_INIT_DONE = 1 << 3

# The ports gate o_req_ready and o_rsp_valid with the registered reset, so
# both read low from the cycle after the first edge with i_rst_n low
RESET_QUIET_AFTER = 1
# A read returns STATUS of its setup cycle, and the first one after a reset
# may start in the third cycle with i_rst_n high
FIRST_SETUP_AFTER_RELEASE = 2

RESET_LENGTHS = (1, 2, 3)
LEAF_WORD = 64
QUEUE_DEPTH = 16

# Writes land in the middle of the low phase, after the environment has
# driven and checked the cycle and before the rising edge that closes it
MID_CYCLE_PS = 250

KINDS = ("alloc", "free", "batch", "reserved")

# The front end counts the claim of the FREE in acceptance in the repeat test.
# Leaving it out gave this repeat, but a merging FREE then delayed the batch
# taken on the repeat by 7 to 11 cycles, past the 4 that a free may delay an
# allocation.
add_known_misses(
    [
        (
            "test_free_behind_refill_wait",
            ANY,
            "responses",
            "with the order-0 queue full, three more free blocks in the bitmap and a FREE in flight that pushes one out, "
            "the lone stream gets no repeat grant, although the queue can still give a full batch",
            "gave no repeat grant",
        ),
    ]
)


def kind_of(ticket: Ticket) -> str:
    return {Op.ALLOC: "alloc", Op.FREE: "free", Op.BATCH: "batch"}.get(ticket.request.op, "reserved")


class PortWatch:
    """o_req_ready and o_rsp_valid in every cycle, after the inputs of the cycle are driven."""

    def __init__(self, env: Env):
        self.env = env
        self.ready: dict[int, Optional[int]] = {}
        self.valid: dict[int, Optional[int]] = {}
        self._task = cocotb.start_soon(self._sample())

    async def _sample(self) -> None:
        dut = self.env.dut
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            cycle = self.env.cycle
            ready, valid = dut.o_req_ready.value, dut.o_rsp_valid.value
            self.ready[cycle] = int(ready) if ready.is_resolvable else None
            self.valid[cycle] = int(valid) if valid.is_resolvable else None

    def quiet(self, first: int, last: int, what: str) -> None:
        for cycle in range(first, last + 1):
            if cycle not in self.ready:
                self.env.fail(f"{what}: the ports were not sampled in cycle {cycle}")
            ready, valid = self.ready[cycle], self.valid[cycle]
            if ready != 0 or valid != 0:
                self.env.fail(
                    f"{what}: o_req_ready {ready} and o_rsp_valid {valid} in cycle {cycle}, "
                    f"where both must be low from cycle {first} to cycle {last}"
                )

    def ready_low(self, first: int, last: int, what: str) -> None:
        for cycle in range(first, last + 1):
            ready = self.ready.get(cycle, -1)
            if ready != 0:
                self.env.fail(f"{what}: o_req_ready {ready} in cycle {cycle}, where it must be low from cycle {first} to cycle {last}")


async def mid_cycle(env: Env) -> None:
    await FallingEdge(env.dut.i_clk)
    await Timer(MID_CYCLE_PS, "ps")
    env.raise_error()


def pull_reset(env: Env, cycles: int) -> int:
    """Drive i_rst_n low in the middle of the current cycle, so that the
    edge closing it and the next cycles - 1 edges see it low. The
    environment takes over from the next falling edge. Returns the cycle."""
    env.reset_done.clear()
    env.budget += env.init_budget()
    env.reset_cycles = cycles
    env._apply_reset()
    return env.cycle


async def reset_on_acceptance(env: Env, wanted: Callable[[Ticket], bool], cycles: int, limit: int) -> Optional[Ticket]:
    """Reset in the cycle whose closing edge accepts a wanted request."""
    start = env.cycle
    while env.cycle - start < limit:
        await mid_cycle(env)
        history = env.scoreboard.history
        if history and history[-1].accept_cycle == env.cycle and wanted(history[-1]):
            pull_reset(env, cycles)
            return history[-1]
    return None


async def follow_reset(env: Env, watch: PortWatch, reset_cycle: int, what: str) -> None:
    """After a pulled reset, present a request on every stream through the
    initialization and check that the ports stay quiet until it ends."""
    await env.reset_done.wait()
    env.raise_error()
    waiting = [env.send(Request(Op.ALLOC, order=0, gap=0), stream) for stream in range(env.streams)]
    await env.wait_init()
    last_busy = env.init_last_busy
    if last_busy is None:
        env.fail(f"{what}: no STATUS read saw INIT_BUSY 1 after the reset")
    watch.quiet(reset_cycle + RESET_QUIET_AFTER, last_busy, what)
    await env.settle()
    for ticket in waiting:
        if ticket.accept_cycle <= last_busy:
            env.fail(f"{what}: {ticket.request.describe()} accepted at cycle {ticket.accept_cycle}, STATUS.INIT_BUSY read 1 for cycle {last_busy}")
        env.expect(ticket, Status.OK)


async def check_fresh_pool(env: Env, seed: int, ops: int) -> None:
    """Random traffic on a pool that must be exactly the initial one, then everything back."""
    await env.free_all()
    traffic = RandomTraffic(env, ops, seed)
    traffic.start()
    await env.settle()
    traffic.stop()
    await env.free_all()


async def present_at(env: Env, request: Request, stream: int, cycle: int) -> Ticket:
    """Present a request first in the given cycle."""
    while env.cycle < cycle - 1:
        await RisingEdge(env.dut.i_clk)
        env.raise_error()
    if env.cycle != cycle - 1:
        raise TestbenchError(f"a request for cycle {cycle} was asked for at cycle {env.cycle}")
    request.gap = 0
    return env.send(request, stream)


async def quiet_engine(env: Env) -> None:
    await env.settle()
    await env.wait_idle()
    await env.cycles(64)


def random_ranges(env: Env, rng: random.Random) -> list[tuple[int, int]]:
    pages = env.build.num_pages
    return [(rng.randrange(pages), rng.randrange(1, pages // 32)) for _ in range(env.build.num_rsv)]


async def write_ranges(env: Env, port: RegisterPort, ranges: list[tuple[int, int]]) -> None:
    for index in range(env.build.num_rsv):
        base, count = ranges[index] if index < len(ranges) else (0, 0)
        await port.write(ADDR_RSV_BASE + 4 * index, base)
        await port.write(ADDR_RSV_COUNT + 4 * index, count)


def rebuild_floor(model: BuddyModel) -> int:
    """Rebuild time of the interface with no idle wait, a lower bound of every rebuild."""
    blocks, jumps = init_walk(model)
    return init_clear_cycles(model.num_pages) + INIT_STEP_CYCLES * (blocks + jumps) + INIT_REINIT_CYCLES


async def start_reinit(env: Env, port: RegisterPort, ranges: list[tuple[int, int]], at: Optional[int] = None) -> int:
    """Write CTRL.REINIT and move the scoreboard to the new pool. Requests
    accepted up to the write were predicted on the old pool."""
    transfer = await port.write(ADDR_CTRL, CTRL_REINIT, at=at)
    env.budget += env.init_budget()
    env.note_reinit(transfer.cycle)
    build = env.build
    env.scoreboard.model = BuddyModel(build.num_pages, build.max_order, reserved=ranges)
    return transfer.cycle


async def finish_reinit(env: Env, watch: PortWatch, write_cycle: int, what: str) -> None:
    """Follow the rebuild to its end. No request may be accepted, and the
    ready must stay low, from the cycle after the write until STATUS shows
    the pool built."""
    await env.wait_init()
    last_busy = env.init_last_busy
    if last_busy is None:
        env.fail(f"{what}: no STATUS read saw INIT_BUSY 1 after the REINIT write of cycle {write_cycle}")
    watch.ready_low(write_cycle + 1, last_busy, what)
    early = [t for t in env.scoreboard.history if t.accept_cycle is not None and write_cycle < t.accept_cycle <= last_busy]
    if early:
        env.fail(f"{what}: {early[0].request.describe()} accepted at cycle {early[0].accept_cycle}, during the rebuild written at cycle {write_cycle}")
    ctrl = await env.apb.read(ADDR_CTRL)
    if ctrl & CTRL_REINIT:
        env.fail(f"{what}: CTRL.REINIT reads 1 after STATUS.INIT_BUSY fell")


async def prepare(env: Env, kind: str) -> Request:
    """State for a lone request of the kind, and the request."""
    if kind == "alloc":
        return Request(Op.ALLOC, order=0)
    if kind == "batch":
        return Request(Op.BATCH, order=0, count=BATCH_MAX)
    if kind == "reserved":
        return Request(3, order=0)
    # A block whose buddy is free, so the free merges. Blocks next to a
    # reserved page have no free buddy and are skipped.
    for _ in range(8):
        ticket = await env.do(Request(Op.ALLOC, order=0))
        env.expect(ticket, Status.OK)
        page = ticket.pages[0]
        if page ^ 1 in env.model.free_blocks(0):
            return Request(Op.FREE, order=0, page=page)
    env.fail("eight order-0 allocations found no block with a free buddy")
    return Request(Op.FREE)


def copy_request(request: Request) -> Request:
    return Request(request.op, request.order, request.count, request.page)


# Reset on an acceptance


@tkv_test()
async def test_reset_on_acceptance(dut):
    """A reset whose first edge is the edge that accepts an ALLOC, a FREE,
    a BATCH or a reserved operation, on an idle engine and under traffic on
    every stream, held for one to three cycles. Requests presented through
    the initialization must wait for its end, and the pool must then be the
    initial one under traffic."""
    env = await Env.create(dut, seed=701, budget=300_000, name="reset on acceptance")
    watch = PortWatch(env)
    made: Counter[str] = Counter()

    # Lone request on an idle engine
    for index, kind in enumerate(KINDS):
        cycles = RESET_LENGTHS[index % len(RESET_LENGTHS)]
        request = await prepare(env, kind)
        await quiet_engine(env)
        ticket = env.send(request, 0)
        hit = await reset_on_acceptance(env, lambda t, ticket=ticket: t is ticket, cycles, limit=200)
        if hit is None:
            env.fail(f"lone {request.describe()} was not accepted within 200 cycles")
        what = f"reset of {cycles} cycles on the acceptance of a lone {request.describe()} at cycle {hit.accept_cycle}"
        dut._log.info("%s", what)
        await follow_reset(env, watch, hit.accept_cycle, what)
        made[kind] += 1
        await check_fresh_pool(env, seed=7012 + index, ops=30)

    # Under traffic, on the acceptance of an answered OK request of each kind
    for index, kind in enumerate(KINDS[:3]):
        cycles = RESET_LENGTHS[(index + 1) % len(RESET_LENGTHS)]
        env.set_gaps(0, 0)
        traffic = RandomTraffic(env, 100_000, seed=7020 + index, error_rate=0.3 if kind == "reserved" else 0.04)
        traffic.start()
        await env.cycles(env.rng.randrange(30, 150))

        def wanted(ticket: Ticket, kind=kind) -> bool:
            return kind_of(ticket) == kind and (kind == "reserved" or ticket.expected_status == Status.OK)

        hit = await reset_on_acceptance(env, wanted, cycles, limit=3000)
        traffic.stop()
        if hit is None:
            env.fail(f"no {kind} request was accepted in 3000 cycles of traffic")
        in_flight = sum(len(queue) for _, queue in env.reset_in_flight)
        what = f"reset of {cycles} cycles on the acceptance of {hit.request.describe()} at cycle {hit.accept_cycle} under traffic"
        dut._log.info("%s, %d responses outstanding", what, in_flight)
        await follow_reset(env, watch, hit.accept_cycle, what)
        made[kind] += 1
        await check_fresh_pool(env, seed=7030 + index, ops=40)

    dut._log.info("resets on an acceptance by kind: %s", dict(made))
    await env.finish()


@tkv_test()
async def test_reset_during_rebuild(dut):
    """Resets at points through the initialization after a reset, through
    the clear and the walk, and through the rebuild after a CTRL.REINIT
    with new ranges, some with requests still in flight. The reset brings
    the parameter ranges back, and the pool must be their initial pool."""
    env = await Env.create(dut, seed=702, budget=300_000, name="reset during rebuild")
    watch = PortWatch(env)
    port = RegisterPort(env, 7021)
    build = env.build
    rng = random.Random(7022)
    clear = init_clear_cycles(build.num_pages)
    figure, _ = env.init_figure(None)

    # Inside the initialization after a reset, from the cycles in which the
    # logic is still held in reset to the last cycle before INIT_BUSY falls
    points = sorted({1, 2, clear // 2, clear + 2, (clear + figure) // 2, figure - 1})
    for index, point in enumerate(points):
        await env.settle()
        env.reset_done.clear()
        env.budget += env.init_budget()
        env.reset_cycles = 2
        await env.reset_done.wait()
        start = env.init_from
        while env.cycle < start + point:
            await mid_cycle(env)
        if env.cycle != start + point:
            env.fail(f"the reset meant for cycle {point} of the initialization came at cycle {env.cycle - start}")
        cycles = RESET_LENGTHS[index % len(RESET_LENGTHS)]
        reset_cycle = pull_reset(env, cycles)
        what = f"reset of {cycles} cycles at cycle {point} of the initialization of {figure} cycles"
        dut._log.info("%s", what)
        await follow_reset(env, watch, reset_cycle, what)
        await check_fresh_pool(env, seed=7023 + index, ops=20)

    # Inside the rebuild after a REINIT
    for index, point in enumerate((2, clear + 4, -4)):
        ranges = random_ranges(env, rng)
        await write_ranges(env, port, ranges)
        if index % 2 == 0:
            for stream in range(env.streams):
                for _ in range(build.rsp_slots):
                    env.send(Request(Op.ALLOC, order=rng.randrange(build.max_order), gap=0), stream)
            await env.cycles(4)
        in_flight = env.scoreboard.outstanding()
        write_cycle = await start_reinit(env, port, ranges)
        floor = rebuild_floor(env.model)
        if point < 0:
            point += floor
        await mid_cycle(env)
        while env.cycle < write_cycle + point:
            await mid_cycle(env)
        cycles = RESET_LENGTHS[index % len(RESET_LENGTHS)]
        reset_cycle = pull_reset(env, cycles)
        what = (
            f"reset of {cycles} cycles {reset_cycle - write_cycle} cycles after the REINIT write of cycle {write_cycle} "
            f"(rebuild at least {floor} cycles), {in_flight} requests in flight at the write"
        )
        dut._log.info("%s", what)
        await follow_reset(env, watch, reset_cycle, what)

        # The reset restores the parameter ranges
        expected = list(build.reserved) + [(0, 0)] * (build.num_rsv - len(build.reserved))
        for slot, (base, count) in enumerate(expected):
            seen = (await port.read(ADDR_RSV_BASE + 4 * slot), await port.read(ADDR_RSV_COUNT + 4 * slot))
            if seen != (base, count):
                env.fail(f"{what}: reserved range {slot} reads {seen} after the reset, the parameters give {(base, count)}")
        await check_fresh_pool(env, seed=7040 + index, ops=20)
    await env.finish()


# REINIT on an acceptance


@tkv_test()
async def test_reinit_on_acceptance(dut):
    """CTRL.REINIT written in the cycle that accepts a lone ALLOC, FREE,
    BATCH or reserved operation, and one cycle either side, with a second
    REINIT written inside the rebuild, which changes nothing. A request
    accepted by the write's cycle runs on the old pool, and nothing is
    accepted until the new pool is built. Then the same under traffic on
    every stream."""
    env = await Env.create(dut, seed=703, budget=400_000, name="reinit on acceptance")
    watch = PortWatch(env)
    port = RegisterPort(env, 7031)
    build = env.build
    rng = random.Random(7032)
    clear = init_clear_cycles(build.num_pages)
    exact: Counter[str] = Counter()
    trial = 0

    for kind in KINDS:
        for offset in (0, -1, 1) if kind in ("alloc", "free") else (0,):
            ranges = list(build.reserved) if trial % 2 == 0 else random_ranges(env, rng)
            await write_ranges(env, port, ranges)

            # Calibration on the same state gives the cycle of acceptance
            request = await prepare(env, kind)
            await quiet_engine(env)
            planned = env.cycle + 8
            probe = await present_at(env, copy_request(request), 0, planned)
            await env.settle()
            delay = probe.accept_cycle - planned
            await env.free_all()
            request = await prepare(env, kind)
            await quiet_engine(env)

            # The write, a second one inside the rebuild, and the request
            planned = env.cycle + 8
            write_at = planned + delay + offset
            writer = cocotb.start_soon(port.write(ADDR_CTRL, CTRL_REINIT, at=write_at))
            ticket = await present_at(env, request, 0, planned)
            await writer
            env.budget += env.init_budget()
            env.note_reinit(write_at)
            env.scoreboard.model = BuddyModel(build.num_pages, build.max_order, reserved=ranges)
            floor = rebuild_floor(env.model)
            second = [3, 6, 12, clear // 2, clear + 3, (clear + floor) // 2, floor - 8][trial % 7]
            await port.write(ADDR_CTRL, CTRL_REINIT, at=write_at + second)
            what = (
                f"REINIT written at cycle {write_at}, {offset} cycles from the expected acceptance of a lone "
                f"{request.describe()}, a second write {second} cycles later"
            )
            await finish_reinit(env, watch, write_at, what)
            await env.settle()
            if ticket.accept_cycle == write_at:
                exact[kind] += 1
            dut._log.info("%s: probe accepted %d cycles after presentation, %s", what, delay, timeline([ticket]))
            await check_fresh_pool(env, seed=7033 + trial, ops=20)
            trial += 1

    missed = [kind for kind in KINDS if not exact[kind]]
    if missed:
        env.fail(f"no REINIT write fell in the cycle that accepted a lone {', '.join(missed)} request")

    # Under traffic on every stream, until writes have met acceptances
    hits = 0
    for attempt in range(5):
        ranges = random_ranges(env, rng) if attempt % 2 else list(build.reserved)
        await write_ranges(env, port, ranges)
        env.set_gaps(0, 0)
        traffic = RandomTraffic(env, 100_000, seed=7050 + attempt)
        traffic.start()
        write_at = env.cycle + rng.randrange(40, 160)
        await start_reinit(env, port, ranges, at=write_at)
        floor = rebuild_floor(env.model)
        second = [3, 5, clear + 2, floor - 8][attempt % 4]
        met = [t for t in env.scoreboard.history if t.accept_cycle == write_at]
        in_flight = [t for t in env.scoreboard.history if t.accept_cycle is not None and t.accept_cycle <= write_at and not t.done]
        await port.write(ADDR_CTRL, CTRL_REINIT, at=write_at + second)
        what = f"REINIT written at cycle {write_at} under traffic, {len(in_flight)} requests in flight, a second write {second} cycles later"
        await finish_reinit(env, watch, write_at, what)
        await env.cycles(100)
        traffic.stop()
        await env.settle()
        dut._log.info("%s: %s", what, f"accepted {met[0].request.describe()} in the write cycle" if met else "no acceptance in the write cycle")
        hits += bool(met)
        await env.free_all()
        if hits >= 2:
            break
    if not hits:
        env.fail("no REINIT write under traffic fell in a cycle that accepted a request")
    await env.restart()
    await env.finish()


# Scattered layouts


async def lay_out(env: Env, live: dict[int, int], scattered: list[int]) -> None:
    """From any state, a drained pool with the given blocks live, then the
    scattered pages freed. Every other block that overlaps the layout is
    freed and taken back as order-0 pages in one go, and only the few
    blocks of a higher order are then built one by one."""
    await drain_pool(env)
    pages = set(live)
    for page, order in live.items():
        pages.update(range(page, page + (1 << order)))
    overlapping = [
        (page, order)
        for page, order in env.model.live.items()
        if live.get(page) != order and any(p in pages for p in range(page, page + (1 << order)))
    ]
    for index, (page, order) in enumerate(overlapping):
        env.send(Request(Op.FREE, order=order, page=page), lane(env, index))
    await env.settle()
    remaining = sum(1 << order for _, order in overlapping)
    index = 0
    while remaining:
        count = min(BATCH_MAX, remaining)
        env.send(Request(Op.BATCH, order=0, count=count), lane(env, index))
        remaining -= count
        index += 1
    await env.settle()
    if any(env.model.free_count(m) for m in range(env.build.max_order)):
        env.fail("taking back the freed layout as order-0 pages left free blocks")
    for page, order in sorted(live.items()):
        if order and env.model.live.get(page) != order:
            await make_live(env, page, order)
    for index, page in enumerate(scattered):
        env.send(Request(Op.FREE, order=0, page=page), lane(env, index))
    await env.settle()
    if env.model.free_blocks(0) != sorted(scattered) or any(env.model.free_count(m) for m in range(1, env.build.max_order)):
        env.fail(f"the layout left free order-0 blocks {env.model.free_blocks(0)[:4]} and free counts {[env.model.free_count(m) for m in range(env.build.max_order)]}")
    await env.check_free_counts()
    await env.cycles(64)


def region_live(base: int, pages: int) -> dict[int, int]:
    return {page: 0 for page in range(base, base + pages)}


async def lay_leaf_words(env: Env, below: int, region: int) -> tuple[int, list[int], dict[int, int]]:
    """A live order-0 region of the given size at the lowest free place, and
    one free order-0 page per leaf word elsewhere below the limit."""
    await drain_pool(env)
    base = usable_region(env, region)
    await make_region(env, base, region, 0)
    scattered = await leaf_word_pool(env, min(env.build.num_pages, below), avoid=(base, base + region))
    live = region_live(base, region)
    for page in scattered:
        live[page - 1] = 0
        live[page] = 0
    return base, scattered, live


def spread(env: Env, index: int) -> int:
    """Streams other than 0 in turn, or stream 0 alone."""
    return 1 + index % (env.streams - 1) if env.streams > 1 else 0


# Frees behind a refilling batch


@tkv_test()
async def test_frees_behind_refilling_batch(dut):
    """A batch of 16 takes the queued order-0 blocks, and a second batch
    must wait for a refill of blocks that sit one per leaf word. Frees on
    the other streams follow it back to back, some that merge and some
    that do not, and some of other orders. The latency of the waiting
    batch and of every free is measured."""
    env = await Env.create(dut, seed=704, budget=400_000, name="frees behind refilling batch")
    build = env.build
    made = 0
    supply, scattered, live = await lay_leaf_words(env, LEAF_WORD * 128, 256)
    if len(scattered) < 3 * QUEUE_DEPTH:
        env.fail(f"only {len(scattered)} leaf words could be given a free page")

    # Order-1 and order-2 blocks to free, in the upper half of the supply
    upper = supply + 128
    for page in range(upper, upper + 64, 4):
        live.pop(page, None)
        live.pop(page + 1, None)
        live[page] = 1
    for page in range(upper + 64, upper + 128, 8):
        for offset in range(8):
            live.pop(page + offset, None)
        live[page] = 2
        live[page + 4] = 0
        live[page + 5] = 0
        live[page + 6] = 1

    for name, gap, second_stream in (("together", 0, 0), ("three later", 3, 1), ("sixteen later", 16, 0)):
        await lay_out(env, live, scattered)
        # Frees of lone blocks, of buddy pairs and of higher orders, mixed
        frees = []
        for index in range(8):
            frees.append(Request(Op.FREE, order=0, page=supply + 2 * index + 1))
            frees.append(Request(Op.FREE, order=0, page=supply + 32 + (index // 2) * 2 + index % 2))
            if index < 4:
                frees.append(Request(Op.FREE, order=1, page=upper + 8 * index))
            else:
                frees.append(Request(Op.FREE, order=2, page=upper + 64 + 8 * (index - 4)))
        first = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
        second = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), second_stream % env.streams)
        tickets = []
        for index, request in enumerate(frees):
            stream = spread(env, index)
            request.gap = gap if index < max(1, env.streams - 1) else 0
            tickets.append(env.send(request, stream))
        await env.settle()

        env.expect(first, Status.OK)
        env.expect(second, Status.OK)
        for ticket in tickets:
            env.expect(ticket, Status.OK)
        behind = [t for t in tickets if t.sequence > second.sequence]
        close = [t for t in behind if t.accept_cycle - second.accept_cycle <= 2 * env.streams]
        detail = f"{name}: batch of 16 over leaf words accepted at {second.accept_cycle} with latency {second.latency}"
        env.measure("batch latency", second.latency, ALLOC_BOUND, detail)
        for ticket in tickets:
            env.measure("free latency", ticket.latency, free_bound(build.max_order), f"{detail}, {ticket.request.describe()} accepted at {ticket.accept_cycle}")
        dut._log.info(
            "%s, port hold %d; %d frees behind it, %d within %d cycles, free latency up to %d of %d",
            detail,
            second.port_hold,
            len(behind),
            len(close),
            2 * env.streams,
            max(t.latency for t in tickets),
            free_bound(build.max_order),
        )
        made += bool(close)
        await env.check_free_counts()
    if not made:
        env.fail(f"in no variant was a free accepted within {2 * env.streams} cycles behind the waiting batch, so the case was not made")
    await env.restart()
    await env.finish()


# Longest free chain


def chain_pieces(base: int, top: int, high: bool) -> list[tuple[int, int]]:
    """The pieces of one top-order block that free into each other, the
    smallest first. From the low end they are base (0), base+1 (0), base+2
    (1) and so on, and from the high end the mirror of that."""
    size = 1 << top
    if not high:
        return [(base, 0)] + [(base + (1 << order), order) for order in range(top)]
    return [(base + size - 1, 0)] + [(base + size - (2 << order), order) for order in range(top)]


async def carve_pieces(env: Env, base: int, top: int, high: bool) -> list[tuple[int, int]]:
    """Free the top block at base on a drained pool and allocate its pieces."""
    env.expect(await env.do(Request(Op.FREE, order=top, page=base)), Status.OK)
    pieces = chain_pieces(base, top, high)
    # Lowest-first allocation hands out the low end smallest first and the high end largest first
    for page, order in pieces if not high else list(reversed(pieces[1:])) + [pieces[0]]:
        env.expect(await env.do(Request(Op.ALLOC, order=order)), Status.OK, [page])
    return pieces


@tkv_test()
async def test_longest_free_chain(dut):
    """Frees of the pieces of a top-order block back to back, each merging
    with what the free before it made, from the low and the high end, in
    both directions, and on up to four blocks at once interleaved over the
    streams. An allocation of the top order follows the last free. Every
    free is timed against 2*MAX_ORDER+8."""
    env = await Env.create(dut, seed=705, budget=300_000, name="longest free chain")
    build = env.build
    top = build.max_order - 1
    bound = free_bound(build.max_order)
    worst = (0, "")

    await drain_pool(env)
    for blocks in sorted({1, min(4, env.streams)}):
        for high in (False, True):
            for direction in ("smallest first", "largest first"):
                bases = top_blocks(env)[:blocks]
                if len(bases) < blocks:
                    env.fail(f"only {len(bases)} live top-order blocks")
                chains = []
                for base in bases:
                    pieces = await carve_pieces(env, base, top, high)
                    chains.append(pieces if direction == "smallest first" else list(reversed(pieces)))
                await env.wait_idle()
                await env.cycles(32)

                # Interleaved over the blocks, one stream after another
                order = [chain[step] for step in range(len(chains[0])) for chain in chains]
                tickets = [env.send(Request(Op.FREE, order=o, page=p, gap=0), lane(env, index)) for index, (p, o) in enumerate(order)]
                # On the stream of the last free, so that it is accepted after it
                follow = env.send(Request(Op.ALLOC, order=top, gap=0), lane(env, len(order) - 1))
                await env.settle()

                for ticket in tickets:
                    env.expect(ticket, Status.OK)
                env.expect(follow, Status.OK, [bases[0]])
                name = f"{blocks} blocks from the {'high' if high else 'low'} end, {direction}"
                longest = max(tickets, key=lambda t: t.latency)
                detail = f"{name}: {longest.request.describe()} accepted at {longest.accept_cycle}"
                for ticket in tickets:
                    env.measure("free latency", ticket.latency, bound, f"{name}: {ticket.request.describe()} accepted at {ticket.accept_cycle}")
                if longest.latency > worst[0]:
                    worst = (longest.latency, detail)
                cycles = [t.accept_cycle for t in tickets]
                dut._log.info(
                    "%s: %d frees over %d cycles, latencies %s against %d, allocation after %d cycles",
                    name,
                    len(tickets),
                    max(cycles) - min(cycles),
                    [t.latency for t in sorted(tickets, key=lambda t: t.sequence)],
                    bound,
                    follow.latency,
                )

                # Every block merged back whole, the first taken by the allocation
                merged = set(env.model.free_blocks(top)) | {bases[0]}
                missing = [base for base in bases if base not in merged]
                if missing:
                    env.fail(f"{name}: the blocks at {missing} did not merge back to order {top}")
                await env.check_free_counts()
                await drain_pool(env)
    dut._log.info("longest free latency %d of %d cycles, %s", worst[0], bound, worst[1])
    await env.restart()
    await env.finish()


# Refill meets low inserts


@tkv_test()
async def test_refill_meets_low_inserts(dut):
    """A batch of 16 takes the queued order-0 blocks, so the queue refills
    from blocks that sit one per leaf word. At offsets through the refill,
    frees insert order-0 blocks below the words being read, allocations
    take them out again, and a last batch needs the refilled blocks."""
    env = await Env.create(dut, seed=706, budget=400_000, name="refill meets low inserts")
    low, scattered, live = await lay_leaf_words(env, LEAF_WORD * 128, 256)
    if len(scattered) < 3 * QUEUE_DEPTH:
        env.fail(f"only {len(scattered)} leaf words could be given a free page")
    refill_from = sorted(scattered)[QUEUE_DEPTH]
    if low + 256 > refill_from:
        env.fail(f"the low region at {low} reaches the refilled words from page {refill_from}")
    rng = random.Random(7061)
    longest = 0

    for offset in (0, 4, 9, 15, 21):
        await lay_out(env, live, scattered)
        drain = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
        while drain.accept_cycle is None:
            await env.cycles(1)
        await env.cycles(offset)

        # Inserts below the refill, each followed by an allocation that can take it
        pages = rng.sample(range(low + 1, low + 256, 2), 6)
        requests = []
        for page in pages:
            requests.append(Request(Op.FREE, order=0, page=page, gap=0))
            requests.append(Request(Op.ALLOC, order=0, gap=0))
        requests.append(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0))
        tickets = [env.send(request, spread(env, index)) for index, request in enumerate(requests)]
        await env.settle()

        env.expect(drain, Status.OK, sorted(scattered)[:QUEUE_DEPTH])
        for ticket in tickets:
            env.expect(ticket, Status.OK)
        first = min(t.accept_cycle for t in tickets)
        longest = max(longest, max(t.latency for t in tickets))
        dut._log.info(
            "offset %d: first insert accepted %d cycles after the draining batch, latencies %s",
            offset,
            first - drain.accept_cycle,
            [t.latency for t in sorted(tickets, key=lambda t: t.sequence)],
        )
        await env.check_free_counts()
    dut._log.info("longest latency of the requests around the refill: %d cycles", longest)
    await env.restart()
    await env.finish()


# Free into a refilling word


def dense_words(env: Env, words: int) -> tuple[list[int], dict[int, int]]:
    """The lowest unreserved leaf words, every page of them live at order 0."""
    model = env.model
    chosen = []
    for word in range(env.build.num_pages // LEAF_WORD):
        base = word * LEAF_WORD
        if not any(model.is_reserved(page) for page in range(base, base + LEAF_WORD)):
            chosen.append(base)
        if len(chosen) == words:
            break
    if len(chosen) < words:
        env.fail(f"only {len(chosen)} unreserved leaf words")
    live = {}
    for base in chosen:
        live.update(region_live(base, LEAF_WORD))
    return chosen, live


@tkv_test()
async def test_free_into_refilling_word(dut):
    """Leaf words that each hold one free order-0 block among live
    neighbours. A batch of 16 takes the queued ones, and at offsets
    through the refill a free lands in a word being read, either a new
    block or the buddy of the free one, which merges and takes it away.
    Then frees of neighbouring blocks in one word back to back, in a
    bitmap word with the queue stocked and in a word being refilled."""
    env = await Env.create(dut, seed=707, budget=500_000, name="free into refilling word")
    chosen, live = dense_words(env, 2 * QUEUE_DEPTH + 8)
    scattered = [base + 1 for base in chosen]
    refilled = chosen[QUEUE_DEPTH : 2 * QUEUE_DEPTH]

    def inserts(bases: list[int]) -> list[Request]:
        return [Request(Op.FREE, order=0, page=base + 3 + 2 * (index % 3)) for index, base in enumerate(bases)]

    def merges(bases: list[int]) -> list[Request]:
        return [Request(Op.FREE, order=0, page=base) for base in bases]

    def neighbours(base: int) -> list[Request]:
        # Lone blocks first, then their buddies, so the later frees merge
        # with blocks written a cycle or two earlier in the same word
        pages = [base + 3, base + 5, base + 7, base + 2, base + 4, base + 6, base + 9, base + 8]
        return [Request(Op.FREE, order=0, page=page) for page in pages]

    def takers() -> list[Request]:
        return [Request(Op.BATCH, order=0, count=BATCH_MAX), Request(Op.ALLOC, order=1), Request(Op.ALLOC, order=2), Request(Op.ALLOC, order=0)]

    async def run(name: str, offset: Optional[int], frees: list[Request]) -> None:
        await lay_out(env, live, scattered)
        drain = None
        if offset is not None:
            drain = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
            while drain.accept_cycle is None:
                await env.cycles(1)
            await env.cycles(offset)
        tickets = [env.send(Request(r.op, r.order, r.count, r.page, gap=0), spread(env, index)) for index, r in enumerate(frees)]
        while any(t.accept_cycle is None for t in tickets):
            await env.cycles(1)
        after = [env.send(Request(r.op, r.order, r.count, gap=0), lane(env, index)) for index, r in enumerate(takers())]
        await env.settle()
        if drain is not None:
            env.expect(drain, Status.OK, scattered[:QUEUE_DEPTH])
        for ticket in tickets:
            env.expect(ticket, Status.OK)
        cycles = sorted(t.accept_cycle for t in tickets)
        start = drain.accept_cycle if drain is not None else cycles[0]
        dut._log.info(
            "%s: frees accepted %d to %d cycles after the start, latencies %s, then %s",
            name,
            cycles[0] - start,
            cycles[-1] - start,
            [t.latency for t in sorted(tickets, key=lambda t: t.sequence)],
            ", ".join(f"{t.request.describe()} {t.expected_status.name} after {t.latency}" for t in after),
        )
        await env.check_free_counts()

    for offset in (0, 9):
        await run(f"new blocks in refilled words, offset {offset}", offset, inserts(refilled[offset % 8 : offset % 8 + 6]))
    for offset in (4, 13):
        await run(f"buddies in refilled words, offset {offset}", offset, merges(refilled[offset % 8 : offset % 8 + 4]))
    await run("neighbours in a bitmap word", None, neighbours(chosen[2 * QUEUE_DEPTH + 4]))
    await run("neighbours in a queued word", None, neighbours(chosen[3]))
    await run("neighbours in a refilled word, offset 3", 3, neighbours(refilled[3]))
    await env.restart()
    await env.finish()


# Decode errors at the first reset edges


def force_request(env: Env, stream: int, request: Request) -> None:
    """Present a request on one stream in a reset cycle, in which the
    drivers present nothing, with every response ready high. The
    environment drives its own values again from the next falling edge."""
    build = env.build
    tag_w = build.tag_w
    env._write("i_req_valid", 1 << stream)
    env._write("i_req_tag", (request.tag & mask(tag_w)) << (tag_w * stream))
    env._write("i_req_op", (request.op & mask(OP_W)) << (OP_W * stream))
    env._write("i_req_order", (request.order & mask(ORDER_W)) << (ORDER_W * stream))
    env._write("i_req_count", (request.count & mask(COUNT_W)) << (COUNT_W * stream))
    env._write("i_req_page", (request.page & mask(REQ_PAGE_W)) << (REQ_PAGE_W * stream))
    env._write("i_rsp_ready", mask(build.num_streams))


@tkv_test()
async def test_reset_on_decode_error(dut):
    """A request with a reserved operation code accepted at the first edge
    with i_rst_n low, and a FREE with a page beyond the pool presented from
    the next cycle with every response ready high, for resets of one, two
    and three cycles. The stream keeps the FREE valid through the reset and
    the initialization, so it is accepted once after them and answered
    BAD_RANGE once. The reserved request is never answered, and after the
    initialization the error log is empty and no ERROR event is pending."""
    env = await Env.create(dut, seed=708, budget=100_000, name="reset on decode error")
    watch = PortWatch(env)

    for cycles in RESET_LENGTHS:
        await quiet_engine(env)
        ticket = env.send(Request(3, order=0, gap=0), 0)
        hit = await reset_on_acceptance(env, lambda t, ticket=ticket: t is ticket, cycles, limit=200)
        if hit is None:
            env.fail(f"a lone {ticket.request.describe()} was not accepted within 200 cycles")
        edge = hit.accept_cycle

        # The driver takes the FREE over with the same payload once i_rst_n is high
        beyond = env.send(Request(Op.FREE, order=0, page=env.build.num_pages + 5, gap=0), 0)
        while True:
            await mid_cycle(env)
            if not env.in_reset:
                break
            force_request(env, 0, beyond.request)
        what = f"reset of {cycles} cycles on the acceptance of {hit.request.describe()} at cycle {edge}, {beyond.request.describe()} presented after it"
        dut._log.info("%s", what)
        await follow_reset(env, watch, edge, what)
        if beyond.accept_cycle is None or beyond.accept_cycle <= env.init_last_busy:
            env.fail(f"{what}: the FREE was accepted at cycle {beyond.accept_cycle}, before the initialization ended")
        env.expect(beyond, Status.BAD_RANGE)
        level = await env.apb.read(ADDR_ERR_LEVEL)
        events = await env.apb.read(ADDR_IRQ_STATUS)
        if level != 1 or events != IRQ_INIT_DONE | IRQ_ERROR:
            env.fail(
                f"{what}: ERR_LEVEL reads {level} and IRQ_STATUS 0x{events:x}, while only the FREE answered BAD_RANGE "
                f"after the reset gives 1 and 0x{IRQ_INIT_DONE | IRQ_ERROR:x}"
            )
        if await env.apb.write_error(ADDR_ERR_POP, 1):
            env.fail(f"{what}: the write of ERR_POP returned PSLVERR")
        await env.free_all()
    await env.finish()


# Initialization time after short resets


@tkv_test()
async def test_reset_lengths_init_time(dut):
    """Resets of one, two and three cycles. STATUS reads placed in the third
    cycle with i_rst_n high and in the cycles around the fall of INIT_BUSY
    must show it 1 up to the cycle before the time of the interface and 0
    from that cycle on."""
    env = await Env.create(dut, seed=709, budget=100_000, name="reset lengths and initialization time")
    port = RegisterPort(env, 7091)
    checked = 0

    for cycles in RESET_LENGTHS:
        for probe in ("before", "at"):
            await quiet_engine(env)
            env.reset_done.clear()
            env.budget += env.init_budget()
            env.reset_cycles = cycles
            await env.reset_done.wait()
            env.raise_error()
            release = env.release_cycle
            figure, terms = env.init_figure(None)
            expected = [(FIRST_SETUP_AFTER_RELEASE, True)]
            if probe == "before":
                expected += [(figure - 1, True), (figure + 1, False)]
            else:
                expected += [(figure, False)]
            first = await port.run([Transfer(ADDR_STATUS)], at=release + FIRST_SETUP_AFTER_RELEASE + 1)
            later = await port.run([Transfer(ADDR_STATUS) for _ in expected[1:]], at=release + expected[1][0] + 1)
            seen = []
            for (offset, busy), transfer in zip(expected, list(first) + list(later)):
                setup = transfer.cycle - 1
                value = bool(transfer.value & STATUS_INIT_BUSY)
                seen.append(f"cycle {setup - release} after the release reads {int(value)}")
                if setup - release != offset:
                    env.fail(f"the STATUS read meant for cycle {offset} after the release had its setup in cycle {setup - release}")
                if value != busy:
                    env.fail(
                        f"reset of {cycles} cycles released at cycle {release}: STATUS.INIT_BUSY reads {int(value)} in cycle "
                        f"{offset} after the release, the interface gives {terms} = {figure} cycles"
                    )
                checked += 1
            dut._log.info("reset of %d cycles, %s: %s, against %d", cycles, probe, ", ".join(seen), figure)
            await env.wait_init()
            await env.check_free_counts()
    dut._log.info("%d placed STATUS reads matched the initialization time", checked)
    await env.finish()


# STATUS.IDLE and REINIT behind an acceptance


@tkv_test()
async def test_status_idle_after_acceptance(dut):
    """STATUS reads whose setup cycle falls one to four cycles after the
    acceptance of a lone ALLOC, FREE or BATCH on an idle engine. While the
    request waits for its response, IDLE must read 0."""
    env = await Env.create(dut, seed=710, budget=100_000, name="status idle after acceptance")
    port = RegisterPort(env, 7101)
    hits: Counter[int] = Counter()

    for kind in ("alloc", "free", "batch"):
        for offset in (1, 2, 3, 4):
            request = await prepare(env, kind)
            await quiet_engine(env)
            if not (await env.apb.read(ADDR_STATUS)) & STATUS_IDLE:
                env.fail("STATUS.IDLE reads 0 on an engine with nothing outstanding")
            planned = env.cycle + 8
            probe = await present_at(env, copy_request(request), 0, planned)
            await env.settle()
            delay = probe.accept_cycle - planned
            await env.free_all()

            request = await prepare(env, kind)
            await quiet_engine(env)
            planned = env.cycle + 8
            reader = cocotb.start_soon(port.run([Transfer(ADDR_STATUS)], at=planned + delay + offset + 1))
            ticket = await present_at(env, request, 0, planned)
            transfer = (await reader)[0]
            await env.settle()
            after = transfer.cycle - 1 - ticket.accept_cycle
            idle = bool(transfer.value & STATUS_IDLE)
            dut._log.info(
                "%s accepted at %d, answered after %d cycles, STATUS read with its setup %d cycles after the acceptance shows IDLE %d",
                ticket.request.describe(),
                ticket.accept_cycle,
                ticket.latency,
                after,
                idle,
            )
            if 1 <= after < ticket.latency:
                hits[after] += 1
                if idle:
                    env.fail(
                        f"STATUS.IDLE reads 1 in cycle {transfer.cycle - 1}, {after} cycles after {ticket.request.describe()} was "
                        f"accepted at cycle {ticket.accept_cycle} and {ticket.latency - after} cycles before its response"
                    )
            await env.free_all()
    if not hits[1]:
        env.fail("no STATUS read had its setup in the cycle after an acceptance")
    dut._log.info("STATUS reads while a request waited, by cycles after its acceptance: %s", dict(sorted(hits.items())))
    await env.finish()


@tkv_test()
async def test_reinit_with_alloc_in_write_cycle(dut):
    """CTRL.REINIT written on an idle engine, and written in the cycle that
    accepts a lone ALLOC of the top order, whose queue is stocked. On the
    idle engine the idle wait is 0. With the ALLOC the engine is busy until
    its response is written, so the wait is at least two more than the
    cycles from the write to that response, and the environment must bound
    W from there. It times both rebuilds against W + C + 2(B+J) + 20."""
    env = await Env.create(dut, seed=711, budget=100_000, name="reinit with alloc in write cycle")
    watch = PortWatch(env)
    port = RegisterPort(env, 7111)
    build = env.build
    top = build.max_order - 1

    # Idle engine
    await quiet_engine(env)
    write_cycle = await start_reinit(env, port, list(build.reserved))
    await finish_reinit(env, watch, write_cycle, f"REINIT on an idle engine at cycle {write_cycle}")
    if env.reinit_idle_wait != 0:
        env.fail(f"the REINIT written at cycle {write_cycle} on an idle engine waited {env.reinit_idle_wait} cycles for idle")

    # ALLOC accepted in the write cycle
    made = 0
    for attempt in range(4):
        await quiet_engine(env)
        if env.model.free_count(top) <= QUEUE_DEPTH:
            env.fail(f"order {top} has only {env.model.free_count(top)} free blocks, so its queue is not stocked")
        planned = env.cycle + 8
        probe = await present_at(env, Request(Op.ALLOC, order=top), 0, planned)
        await env.settle()
        delay = probe.accept_cycle - planned
        await env.free_all()
        await quiet_engine(env)

        planned = env.cycle + 8
        write_at = planned + delay
        writer = cocotb.start_soon(port.write(ADDR_CTRL, CTRL_REINIT, at=write_at))
        ticket = await present_at(env, Request(Op.ALLOC, order=top), 0, planned)
        await writer
        env.budget += env.init_budget()
        env.note_reinit(write_at)
        env.scoreboard.model = BuddyModel(build.num_pages, build.max_order, reserved=build.reserved)
        what = f"REINIT written at cycle {write_at} with {ticket.request.describe()} presented at {planned}"
        await finish_reinit(env, watch, write_at, what)
        await env.settle()
        wait = env.reinit_idle_wait
        if ticket.accept_cycle != write_at:
            dut._log.info("%s: accepted at %d, not in the write cycle, attempt %d", what, ticket.accept_cycle, attempt)
            continue
        env.expect(ticket, Status.OK)
        # The environment times the rebuild against the range of W that the
        # ports allow, so here we only make sure that range starts at the ALLOC.
        least = 2 + ticket.response_cycle - (write_at + 1)
        low = env.reinit_wait_range[0] if env.reinit_wait_range is not None else None
        dut._log.info("%s: response after %d cycles, idle wait %s, W from %s, at least %d", what, ticket.latency, wait, low, least)
        if low is None or low < least:
            env.fail(f"{what}: the idle wait is bounded from {low}, and the ALLOC answered at cycle {ticket.response_cycle} gives at least {least}")
        made += 1
        if made == 2:
            break
    if not made:
        env.fail("no REINIT write fell in the cycle that accepted the ALLOC")
    await env.finish()


# A free behind an allocation that waits for a refill


@tkv_test()
async def test_free_behind_refill_wait(dut):
    """Sixteen free order-0 blocks with live buddies, all queued, and up to
    three more above them. A FREE F0 below them pushes the last queued
    block out, an ALLOC or BATCH A is taken on the repeat grant, and a FREE
    F1 presents in the cycle after. In the merging variants F0 instead
    merges with the lowest queued block, so a batch of 16 taken on the
    repeat waits for one block of refill. F1 must meet the free bound
    whatever A waits for, and both latencies are logged."""
    env = await Env.create(dut, seed=712, budget=300_000, name="free behind refill wait")
    build = env.build
    bound = free_bound(build.max_order)
    # With two response slots F0 and A fill the stream, so F1 comes from the next one
    behind = 0 if build.rsp_slots >= 3 or env.streams == 1 else 1

    await drain_pool(env)
    base = usable_region(env, 64)
    worst = (0, "")
    longest_wait = 0
    missed: list[str] = []
    repeats: list[str] = []
    batch = Request(Op.BATCH, order=0, count=BATCH_MAX)
    alloc = Request(Op.ALLOC, order=0)
    # F0 below the queue, as (blocks above the queue, F0, A, F1)
    variants = [(extra, base + 1, allocation, page) for extra in (0, 3) for allocation, page in ((batch, base), (alloc, base), (batch, base + 62))]
    # F0 merging with the queued base + 3, with three blocks in the map
    # only. F1 merges with a block that the refill reaches, with a queued
    # block, with the queued base + 5, or with nothing.
    merging = [
        (3, base + 2, batch, base + 36),
        (3, base + 2, batch, base + 62),
        (3, base + 2, alloc, base + 6),
        (3, base + 2, Request(Op.ALLOC, order=1), base + 4),
    ]
    for extra, release, allocation, page in variants + merging:
        merges = release == base + 2
        free = [base + 2 * index + 1 for index in range(1, QUEUE_DEPTH + 1 + extra)]

        # The region live at order 0, then the free blocks above base + 1
        await drain_pool(env)
        await make_region(env, base, 64, 0)
        for index, block in enumerate(free):
            env.send(Request(Op.FREE, order=0, page=block), lane(env, index))
        await quiet_engine(env)
        if merges and (release ^ 1 not in env.model.free_blocks(0)[:QUEUE_DEPTH] or env.model.free_count(0) <= QUEUE_DEPTH):
            env.fail(f"the layout for F0 at {release} has its buddy outside the queue or no block in the map")

        planned = env.cycle + 8
        first = await present_at(env, Request(Op.FREE, order=0, page=release), 0, planned)
        taken = env.send(Request(allocation.op, allocation.order, allocation.count, gap=0), 0)
        second = await present_at(env, Request(Op.FREE, order=0, page=page), behind, planned + 3)
        await env.settle()
        tickets = [first, taken, second]
        for ticket in tickets:
            env.expect(ticket, Status.OK)
        name = f"{extra} blocks above the queue, F0 {'merging' if merges else 'below the queue'}, {timeline(tickets)}"
        dut._log.info("F0 latency %d, A latency %d, F1 latency %d: %s", first.latency, taken.latency, second.latency, name)
        repeated = taken.accept_cycle == first.accept_cycle + 1
        if merges:
            # F0 takes a queued block away, so after it 15 of the 18 free
            # order-0 blocks are queued and the rule does not give the repeat
            repeats.append(f"{'repeat' if repeated else 'no repeat'} after the merging F0, A waited {taken.latency} cycles")
        elif not repeated:
            missed.append(f"A was not taken on the repeat grant after F0, though the queue of order 0 could still give a full batch: {name}")
            dut._log.error("%s", missed[-1])
        env.measure("free latency", second.latency, bound, f"F1 behind A: {name}")
        if second.latency > worst[0]:
            worst = (second.latency, name)
        longest_wait = max(longest_wait, taken.latency)
    dut._log.info("merging F0: %s", "; ".join(repeats))
    dut._log.info("longest F1 latency %d of %d, longest A latency %d: %s", worst[0], bound, longest_wait, worst[1])
    await env.free_all()
    await env.finish()
    if missed:
        env.fail(f"{len(missed)} of {len(variants)} variants with F0 below the queue gave no repeat grant, first: {missed[0]}")


# A free behind an allocation that waits for a long refill

LEVEL1_WORD = LEAF_WORD * LEAF_WORD


@dataclass(frozen=True)
class LongRefill:
    """Blocks taken first by a batch, frees that insert below the queue and
    push its last blocks out to the bitmap, frees that merge with queued
    blocks, blocks one per level-1 word instead of one per leaf word, and
    the batch presented with the first requests instead of after their
    acceptance, which needs two streams."""

    name: str
    taken: int = 0
    pushes: int = 0
    merging: int = 0
    level1: bool = False
    together: bool = False


# The batch then needs blocks that the walker reads from the bitmap
LONG_REFILLS = (
    LongRefill("two merges over leaf words", merging=2),
    LongRefill("four merges over leaf words", merging=4),
    LongRefill("a batch of 8 and a merge over leaf words", taken=8, merging=1),
    LongRefill("a batch of 12 and three merges over leaf words", taken=12, merging=3),
    LongRefill("four merges over leaf words, the batch with them", merging=4, together=True),
    LongRefill("two merges over level-1 words", merging=2, level1=True),
    LongRefill("three merges over level-1 words", merging=3, level1=True),
    LongRefill("three merges over level-1 words, the batch with them", merging=3, level1=True, together=True),
)

# The queue holds every free block, so the pushed blocks are the only ones
# in the bitmap. With fewer pushes than merges the batch splits a merged block.
SPILLED_REFILLS = (
    LongRefill("one push and one merge over leaf words", pushes=1, merging=1),
    LongRefill("two pushes and one merge over leaf words", pushes=2, merging=1),
    LongRefill("one push and two merges over leaf words", pushes=1, merging=2),
    LongRefill("two pushes and two merges over leaf words", pushes=2, merging=2),
    LongRefill("three pushes and three merges over leaf words", pushes=3, merging=3),
    LongRefill("two pushes and two merges over leaf words, the batch with them", pushes=2, merging=2, together=True),
    LongRefill("two pushes and two merges over level-1 words", pushes=2, merging=2, level1=True),
)

SPILLED_MISS = (
    "a batch of 16 accepted behind a FREE that pushes a block out of a queue that held every free block and a FREE "
    "that merges with a queued block waits inside for the walker"
)
add_known_misses(
    [
        ("test_free_behind_spilled_refill", "small", "free latency", SPILLED_MISS + ", and the FREE behind it misses the free bound"),
        ("test_free_behind_spilled_refill", "small", "alloc delay by free", SPILLED_MISS),
        ("test_free_behind_spilled_refill", "chain", "free latency", SPILLED_MISS + ", and the FREE behind it misses the free bound"),
        ("test_free_behind_spilled_refill", "chain", "alloc delay by free", SPILLED_MISS),
        ("test_free_behind_spilled_refill", "mid", "alloc delay by free", SPILLED_MISS),
        # The default build does not run the test in CI
        ("test_free_behind_spilled_refill", "default", "batch latency", SPILLED_MISS + " past the allocation bound"),
        ("test_free_behind_spilled_refill", "default", "alloc delay by free", SPILLED_MISS),
    ]
)


def open_words(env: Env, start: int, end: int) -> list[int]:
    """First pages of the leaf words from start to end whose first eight pages are unreserved."""
    model = env.model
    end = min(end, env.build.num_pages)
    return [base for base in range(start, end, LEAF_WORD) if not any(model.is_reserved(page) for page in range(base, base + 8))]


def level1_blocks(env: Env) -> list[int]:
    """The second page of the lowest open leaf word of every level-1 word above the first."""
    blocks = []
    for start in range(LEVEL1_WORD, env.build.num_pages, LEVEL1_WORD):
        found = open_words(env, start, start + LEVEL1_WORD)
        if found:
            blocks.append(found[0] + 1)
    return blocks


def long_refill_layout(env: Env, case: LongRefill) -> Optional[tuple[list[int], list[int], list[int]]]:
    """Pages of the inserts, the queued blocks and the bitmap blocks, or None
    where the pool has too few level-1 words. Every block is the second page
    of its own leaf word with a live buddy, and the inserts sit in one word
    below them. The lowest 16 blocks fill the queue. Without inserts the
    bitmap gets the leaf words above them, or the lowest word of every
    level-1 word above the first. With inserts it starts empty, and over
    level-1 words the last queued blocks are the ones in those words."""
    words = open_words(env, 0, LEVEL1_WORD)
    inserts = [words[0] + 3 + 2 * index for index in range(case.pushes)]
    if inserts:
        words = words[1:]
    far = level1_blocks(env) if case.level1 else []
    if case.level1 and len(far) < (case.pushes or case.merging):
        return None
    mapped = []
    if case.pushes:
        queued = [base + 1 for base in words[: QUEUE_DEPTH - len(far[: case.pushes])]] + far[: case.pushes]
    else:
        queued = [base + 1 for base in words[:QUEUE_DEPTH]]
        spare = case.taken + case.merging + 4
        mapped = far[:spare] if case.level1 else [base + 1 for base in words[QUEUE_DEPTH : QUEUE_DEPTH + spare]]
    if len(queued) < QUEUE_DEPTH:
        env.fail(f"only {len(queued)} open leaf words in the first level-1 word")
    return inserts, queued, mapped


def order0_replay(free: list[int], tickets: list[Ticket]) -> dict[int, list[int]]:
    """Pages of every batch among the tickets, replayed in acceptance order
    on the free order-0 blocks of the layout. A free merges when its buddy is
    free, and the merged order-1 block is split again once order 0 runs out.
    Every block around them is live, so nothing merges further."""
    order0 = set(free)
    order1: set[int] = set()
    pages = {}
    for ticket in sorted(tickets, key=lambda t: t.sequence):
        request = ticket.request
        if request.op == Op.FREE:
            if request.page ^ 1 in order0:
                order0.remove(request.page ^ 1)
                order1.add(request.page & ~1)
            else:
                order0.add(request.page)
            continue
        taken = []
        for _ in range(request.count):
            if not order0:
                block = min(order1)
                order1.remove(block)
                order0.update((block, block + 1))
            taken.append(min(order0))
            order0.remove(taken[-1])
        pages[id(ticket)] = taken
    return pages


async def run_long_refill(env: Env, case: LongRefill) -> Optional[tuple[Ticket, Ticket]]:
    """Lay out the case, time the batch on the quiet layout, then run the
    requests of the case around it and check them. Returns the batch and
    the quiet one, or None where the case does not fit the build."""
    dut = env.dut
    build = env.build
    name = case.name
    if case.together and env.streams == 1:
        dut._log.info("%s not run: the batch presents on stream 0 with frees of other streams", name)
        return None
    layout = long_refill_layout(env, case)
    if layout is None:
        dut._log.info("%s not run: too few level-1 words above the first hold an open leaf word", name)
        return None
    inserts, queued, mapped = layout
    live = {}
    for page in queued + mapped + inserts:
        live[page - 1] = 0
        live[page] = 0
    await lay_out(env, live, queued + mapped)
    await quiet_engine(env)

    # The same batch on the quiet layout, and its blocks back
    idle = await env.do(Request(Op.BATCH, order=0, count=BATCH_MAX), 0)
    env.expect(idle, Status.OK, queued)
    for index, page in enumerate(idle.pages):
        env.send(Request(Op.FREE, order=0, page=page), lane(env, index))
    await env.settle()
    if env.model.free_blocks(0) != sorted(queued + mapped):
        env.fail(f"{name}: returning the quiet batch's blocks did not restore the layout")
    await quiet_engine(env)

    # A batch takes the lowest queued blocks, inserts push the last ones
    # out, and frees of buddies take the next ones away
    first = [Request(Op.BATCH, order=0, count=case.taken, gap=0)] if case.taken else []
    first += [Request(Op.FREE, order=0, page=page, gap=0) for page in inserts]
    first += [Request(Op.FREE, order=0, page=page - 1, gap=0) for page in queued[case.taken : case.taken + case.merging]]
    outside = queued[QUEUE_DEPTH - case.pushes :] + mapped if case.pushes else mapped
    beyond = case.taken + case.merging
    if beyond < len(mapped):
        behind = Request(Op.FREE, order=0, page=mapped[beyond] - 1, gap=0)
        behind_what = "merges with the next bitmap block"
    else:
        behind = Request(Op.FREE, order=0, page=queued[case.taken + case.merging] + 1, gap=0)
        behind_what = "has no free buddy"
    after = Request(Op.FREE, order=0, page=outside[0] - 1, gap=0)
    batch = Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0)
    if env.streams == 1:
        tickets = [env.send(request, 0) for request in first]
        held = env.send(batch, 0)
        second = env.send(behind, 0)
        third = env.send(after, 0)
    else:
        planned = env.cycle + 4
        tickets = []
        for index, request in enumerate(first):
            stream = 0 if request.op == Op.BATCH else spread(env, index)
            tickets.append(await present_at(env, request, stream, planned))
        if case.together:
            held = await present_at(env, batch, 0, planned)
        while any(t.accept_cycle is None for t in tickets):
            await env.cycles(1)
        if not case.together:
            held = env.send(batch, 0)
        while held.accept_cycle is None:
            await env.cycles(1)
        second = env.send(behind, spread(env, 0))
        third = env.send(after, spread(env, 1))
    await env.settle()

    # Expected from the layout, in the order in which the requests were accepted
    pages = order0_replay(queued + mapped, tickets + [held])
    for ticket in tickets + [held, second, third]:
        env.expect(ticket, Status.OK, pages.get(id(ticket)))
    needed = sum(1 for page in held.pages if page in outside)
    wanted = min(case.taken + case.merging, case.pushes) if case.pushes else case.taken + case.merging
    if not case.together and needed != wanted:
        env.fail(f"{name}: the batch took {needed} blocks from outside the queue, the layout gives it {wanted}")

    # Bounds. The batch reads order 0 only and takes queued blocks there
    # alone, so it can wait for a refill at order 0 and for the drain of the
    # maps that the frees write above it.
    bound = free_bound(build.max_order)
    summary = f"{name}: {timeline(tickets + [held, second, third])}"
    for ticket in tickets + [second, third]:
        if ticket.request.op == Op.FREE:
            env.measure("free latency", ticket.latency, bound, f"{summary}; worst {ticket.request.describe()}")
    refill = level1_word_refill(build.num_pages) if case.level1 else leaf_word_refill(build.num_pages)
    hold_bound = turn_hold_bound(env.streams, build.max_order, [refill] + [MAP_DRAIN] * (build.max_order - 1), table=True)
    allocations = [t for t in tickets if t.request.op == Op.BATCH] + [held]
    env.measure_turn_holds(allocations, hold_bound, summary, "level-1 words" if case.level1 else "")
    # Only frees are around the batch when no batch goes first
    if not case.taken:
        env.measure("alloc delay by free", held.latency - idle.latency, DELAY_BOUND, f"{summary}; {idle.latency} cycles on the quiet layout")

    dut._log.info("%s", summary)
    dut._log.info(
        "%s: the batch takes %d blocks from outside the queue, held %d cycles at the port against H %d, answered after "
        "%d cycles (%d on the quiet layout), %d from valid; the free behind it %s, latencies %d and %d of %d",
        name,
        needed,
        held.port_hold,
        hold_bound,
        held.latency,
        idle.latency,
        held.from_valid,
        behind_what,
        second.latency,
        third.latency,
        bound,
    )
    await env.check_free_counts()
    return held, idle


async def long_refills(env: Env, cases: tuple[LongRefill, ...]) -> None:
    """Every case that fits the build, then the longest waits of the batch."""
    hold: Optional[tuple[int, str]] = None
    delay: Optional[tuple[int, str]] = None
    for case in cases:
        result = await run_long_refill(env, case)
        if result is None:
            continue
        held, idle = result
        if hold is None or held.port_hold > hold[0]:
            hold = (held.port_hold, case.name)
        if delay is None or held.latency - idle.latency > delay[0]:
            delay = (held.latency - idle.latency, case.name)
    if hold is None or delay is None:
        env.fail("no case fitted the pool, so no batch waited for a long refill")
    env.dut._log.info(
        "longest wait of the batch for its blocks: %d cycles at the port (%s), %d cycles over its latency on the quiet layout (%s)",
        hold[0],
        hold[1],
        delay[0],
        delay[1],
    )
    await env.restart()
    await env.finish()


@tkv_test()
async def test_free_behind_long_refill(dut):
    """Sixteen queued order-0 blocks, each with a live buddy in its own leaf
    word, and more in the bitmap, one per leaf word or one per level-1 word.
    Frees of the buddies of queued blocks merge with them, some after a
    batch has taken the lowest queued blocks, so a batch of 16 presented
    behind them needs several blocks that the walker must read from
    separate words. With several streams the batch also presents together
    with the frees. A free presents in the cycle after the batch is
    accepted and a second one follows it. Every response is checked
    against the model and every free against the free bound, and the
    finish checks every allocation against the allocation bound. The
    batch's hold at the port is checked against H, and its latency against
    the same batch on the quiet layout where only frees are around it."""
    env = await Env.create(dut, seed=713, budget=400_000, name="free behind long refill")
    await long_refills(env, LONG_REFILLS)


@tkv_test()
async def test_free_behind_spilled_refill(dut):
    """As test_free_behind_long_refill, but the queue holds every free
    order-0 block, and frees of new blocks below it push its last blocks
    out to the bitmap before the merging frees take queued blocks away.
    The pushed blocks sit one per leaf word, or one per level-1 word."""
    env = await Env.create(dut, seed=714, budget=400_000, name="free behind spilled refill")
    await long_refills(env, SPILLED_REFILLS)
