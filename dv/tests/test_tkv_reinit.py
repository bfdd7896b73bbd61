"""CTRL.REINIT, rebuilds of the pool and the initial pool around the reserved ranges."""

from __future__ import annotations

import random
from collections import Counter
from typing import Optional

import cocotb

from tkv_apb import RegisterPort
from tkv_env import (
    BATCH_MAX,
    INIT_REINIT_CYCLES,
    INIT_STEP_CYCLES,
    Env,
    Request,
    init_clear_cycles,
    init_walk,
    tkv_test,
)
from tkv_helpers import (
    KINDS,
    QUEUE_DEPTH,
    RESET_LENGTHS,
    PortWatch,
    check_fresh_pool,
    copy_request,
    follow_reset,
    mid_cycle,
    prepare,
    present_at,
    pull_reset,
    quiet_engine,
    timeline,
)
from tkv_model import BuddyModel, Op, Status
from tkv_traffic import RandomTraffic, drain_pool


def edge_pages(env: Env) -> list[int]:
    """Pages just inside and just outside every range, within the pool."""
    pages = set()
    for base, count in env.build.reserved:
        end = base + count
        for page in (base - 1, base, base + 1, end - 2, end - 1, end):
            if 0 <= page < env.build.num_pages:
                pages.add(page)
    return sorted(pages)


@tkv_test()
async def test_reserved_pool(dut):
    """The pool around the reserved ranges, allocated to the last page and given back."""
    env = await Env.create(dut, seed=81, budget=400_000, name="reserved pool")
    build = env.build
    model = env.model
    dut._log.info(
        "%d reserved pages, initial pool of %d blocks: %s",
        model.reserved_pages,
        len(model.initial_blocks),
        model.initial_blocks[:12],
    )

    # Frees at the range edges before anything is allocated
    probes = []
    for index, page in enumerate(edge_pages(env)):
        probes.append(env.send(Request(Op.FREE, order=0, page=page), index % env.streams))
    await env.settle()
    for ticket in probes:
        env.expect(ticket, Status.NOT_ALLOCATED)

    # Everything, largest first, then nothing more at any order
    await drain_pool(env)
    for ticket in env.scoreboard.history:
        if ticket.request.op in (Op.ALLOC, Op.BATCH) and ticket.status == Status.OK:
            for page in ticket.pages:
                covered = [p for p in range(page, page + (1 << ticket.request.order)) if model.is_reserved(p)]
                if covered:
                    env.fail(f"{ticket.request.describe()} returned block {page}, which covers reserved pages {covered[:4]}")
    allocated = sum(1 << order for order in model.live.values())
    if allocated != build.num_pages - model.reserved_pages:
        env.fail(f"{allocated} pages allocated, the pool holds {build.num_pages - model.reserved_pages}")
    refused = []
    for order in range(build.max_order):
        refused.append(env.send(Request(Op.ALLOC, order=order), order % env.streams))
        refused.append(env.send(Request(Op.BATCH, order=order, count=BATCH_MAX), (order + 1) % env.streams))
    await env.settle()
    for ticket in refused:
        env.expect(ticket, Status.NO_SPACE, [])

    # Reserved pages stay unallocated on a full pool
    probes = []
    for index, page in enumerate(edge_pages(env)):
        if model.is_reserved(page):
            probes.append(env.send(Request(Op.FREE, order=0, page=page), index % env.streams))
    await env.settle()
    for ticket in probes:
        env.expect(ticket, Status.NOT_ALLOCATED)
    await env.check_free_counts()

    await env.free_all()
    await env.finish()


ADDR_CTRL = 0x00C
ADDR_RSV_BASE = 0x040
ADDR_RSV_COUNT = 0x060
CTRL_REINIT = 1 << 0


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
