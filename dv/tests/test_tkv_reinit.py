"""CTRL.REINIT, rebuilds of the pool and the initial pool around the reserved ranges."""

from __future__ import annotations

import random
from collections import Counter
from typing import Callable, Optional

import cocotb
from cocotb.triggers import RisingEdge

from tkv_apb import RegisterPort, Transfer
from tkv_env import (
    ADDR_STATUS,
    BATCH_MAX,
    INIT_REINIT_CYCLES,
    INIT_RESET_CYCLES,
    INIT_STEP_CYCLES,
    STATUS_INIT_BUSY,
    Env,
    Request,
    TestbenchError,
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
from tkv_reg_model import CTRL, IRQ_ENABLE, IRQ_INIT_DONE, IRQ_STATUS, RegisterModel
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


@tkv_test()
async def test_reinit_with_decode_error_in_write_cycle(dut):
    """CTRL.REINIT written on a quiet engine in the cycle that accepts a lone
    request with operation code 3. The request is answered BAD_REQUEST at
    acceptance and leaves the engine idle, so W is 0 and STATUS.INIT_BUSY
    reads 0 from the cycle after the write plus C + 2(B+J) + 20. Two
    rebuilds read STATUS one cycle apart around that cycle, so that together
    they pin it."""
    env = await Env.create(dut, seed=719, budget=20_000, name="reinit with decode error in write cycle")
    watch = PortWatch(env)
    port = RegisterPort(env, 7191)
    build = env.build
    length = reinit_build_cycles(build, build_parameters(build))
    pinned = []

    for attempt in range(6):
        phase = len(pinned)
        await quiet_engine(env)
        planned = env.cycle + 8
        probe = await present_at(env, Request(3, order=0), 0, planned)
        await env.settle()
        env.expect(probe, Status.BAD_REQUEST)
        delay = probe.accept_cycle - planned
        await quiet_engine(env)

        planned = env.cycle + 8
        write_at = planned + delay
        writer = cocotb.start_soon(port.write(ADDR_CTRL, CTRL_REINIT, at=write_at))
        ticket = await present_at(env, Request(3, order=0), 0, planned)
        await writer
        env.budget += env.init_budget()
        met = ticket.accept_cycle == write_at
        if met:
            env.note_reinit(write_at, (0, f"a quiet engine and only a decode error accepted in the write cycle {write_at}"))
        else:
            env.note_reinit(write_at)
        env.scoreboard.model = BuddyModel(build.num_pages, build.max_order, reserved=build.reserved)
        what = f"REINIT written at cycle {write_at} with a request of operation code 3 presented at {planned}"

        # INIT_BUSY is 1 up to write + length and 0 from the cycle after
        end = write_at + 1 + length
        reads = await port.run([Transfer(ADDR_STATUS), Transfer(ADDR_STATUS)], at=end - phase)
        await finish_reinit(env, watch, write_at, what)
        await env.settle()
        env.expect(ticket, Status.BAD_REQUEST)
        if not met:
            dut._log.info("%s: accepted at %d, not in the write cycle, attempt %d", what, ticket.accept_cycle, attempt)
            continue
        for transfer in reads:
            setup = transfer.cycle - 1
            busy = transfer.value & STATUS_INIT_BUSY
            if transfer.error or busy != int(setup < end):
                env.fail(
                    f"{what}, accepted in the write cycle and answered BAD_REQUEST at cycle {ticket.response_cycle}: STATUS read "
                    f"with setup cycle {setup} gave INIT_BUSY {busy}, the idle wait of 0 gives 1 up to cycle {end - 1} and 0 from {end}"
                )
        dut._log.info("%s: INIT_BUSY by setup cycle %s, first 0 expected at %d", what, [(t.cycle - 1, t.value & STATUS_INIT_BUSY) for t in reads], end)
        pinned.append(write_at)
        if len(pinned) == 2:
            break
    if len(pinned) < 2:
        env.fail(f"only {len(pinned)} of 6 REINIT writes fell in the cycle that accepted the request of operation code 3")
    await env.check_free_counts()
    await env.finish()


# REINIT written while a build runs

# The build after a reset, counted from its first cycle with i_rst_n high:
# two cycles leave reset and two issue the clear, the clear takes C, the busy
# flags four more, then come the walk, one cycle that ends it and the drain.
CLEAR_START = 4
WALK_AFTER_CLEAR = 4
DRAIN_CYCLES = 8
# The first APB access after a reset, its setup in the third cycle with i_rst_n high
FIRST_ACCESS = 3
# IRQ_STATUS takes an event at the close of its cycle, and o_irq follows one cycle later
IRQ_RISE_AFTER_EVENT = 2
# Cycles after the reset build at which a REINIT build on a quiet engine is started
AFTER_BUILD_START = 64


def walk_cycles(build, ranges) -> int:
    blocks, jumps = init_walk(BuddyModel(build.num_pages, build.max_order, reserved=ranges))
    return INIT_STEP_CYCLES * (blocks + jumps)


def reset_build_end(build, release: int) -> int:
    """First cycle in which STATUS.INIT_BUSY reads 0 after the reset build."""
    return release + init_clear_cycles(build.num_pages) + walk_cycles(build, build_parameters(build)) + INIT_RESET_CYCLES


def reinit_build_cycles(build, ranges) -> int:
    """Cycles from the one after a taken REINIT write in which INIT_BUSY
    reads 1, with an idle wait W of 0."""
    return init_clear_cycles(build.num_pages) + walk_cycles(build, ranges) + INIT_REINIT_CYCLES


def build_parameters(build) -> list[tuple[int, int]]:
    return list(build.reserved) + [(0, 0)] * (build.num_rsv - len(build.reserved))


def moved_ranges(build, rng: random.Random, first_only: bool = False) -> list[tuple[int, int]]:
    """Ranges whose walk differs from the parameters', so that the pool and the
    build time tell them apart. With first_only, only the count of range 0 moves."""
    pages = build.num_pages
    parameters = build_parameters(build)
    for _ in range(32):
        if first_only:
            base, count = parameters[0]
            ranges = [(base, count + rng.randrange(pages // 16, pages // 4))] + parameters[1:]
        else:
            base = rng.randrange(pages // 8, pages // 2) | 1
            count = rng.randrange(3, pages // 16)
            ranges = [
                (base, count),
                (base + count // 2 + 1, rng.randrange(count // 2 + 2, count + 200)),
                (pages - rng.randrange(1, 40), rng.randrange(40, 5000)),
                (rng.randrange(pages // 2, pages) | 2, rng.randrange(1, 70)),
            ]
            ranges = (ranges + [(0, 0)] * build.num_rsv)[: build.num_rsv]
        if walk_cycles(build, ranges) != walk_cycles(build, parameters):
            return ranges
    raise TestbenchError("32 draws of reserved ranges found none whose walk differs from the parameters'")


def range_writes(ranges: list[tuple[int, int]], only: Optional[list[int]] = None) -> list[Transfer]:
    writes = []
    for index, (base, count) in enumerate(ranges):
        if only is None or index in only:
            writes.append(Transfer(ADDR_RSV_BASE + 4 * index, write=True, data=base))
            writes.append(Transfer(ADDR_RSV_COUNT + 4 * index, write=True, data=count))
    return writes


class Schedule:
    """APB transfers placed on their access cycles. Accesses two cycles apart
    run back to back, and a new group needs one idle cycle before it.
    Writes must fit, and a read that collides with a placed transfer is
    left out."""

    def __init__(self):
        self.items: dict[int, Transfer] = {}

    def free(self, access: int) -> bool:
        return all(abs(access - other) >= 2 for other in self.items)

    def write(self, access: int, transfer: Transfer) -> None:
        if not self.free(access):
            raise TestbenchError(f"the write of 0x{transfer.address:03x} for cycle {access} collides with {sorted(self.items)}")
        self.items[access] = transfer

    def writes_from(self, access: int, transfers: list[Transfer]) -> int:
        for transfer in transfers:
            self.write(access, transfer)
            access += 2
        return access

    def read(self, setup: int, address: int) -> bool:
        access = setup + 1
        if not self.free(access):
            return False
        self.items[access] = Transfer(address)
        return True

    async def run(self, port: RegisterPort, marks: dict[int, Callable[[], None]]) -> None:
        """Run every transfer. marks are called after the rising edge that
        closes their cycle, ahead of the transfers that follow."""
        env = port.env
        order = sorted(self.items)
        groups: list[list[int]] = []
        for access in order:
            if groups and access == groups[-1][-1] + 2:
                groups[-1].append(access)
            else:
                groups.append([access])
        watcher = cocotb.start_soon(run_marks(env, marks))
        for group in groups:
            await port.run([self.items[access] for access in group], at=group[0])
            for access in group:
                if self.items[access].cycle != access:
                    raise TestbenchError(f"the APB access meant for cycle {access} ran in cycle {self.items[access].cycle}")
        await watcher

    def reads(self, address: int) -> list[tuple[int, Transfer]]:
        return [(access - 1, t) for access, t in sorted(self.items.items()) if not t.write and t.address == address]


async def run_marks(env: Env, marks: dict[int, Callable[[], None]]) -> None:
    for cycle in sorted(marks):
        while env.cycle < cycle:
            await RisingEdge(env.dut.i_clk)
        if env.cycle != cycle:
            raise TestbenchError(f"a mark for cycle {cycle} came at cycle {env.cycle}")
        await RisingEdge(env.dut.i_clk)
        marks[cycle]()


class Expected:
    """What STATUS.INIT_BUSY and CTRL.REINIT read in a cycle, from the builds
    that the specification gives: closed intervals of busy cycles, and those
    started by a REINIT, in which CTRL.REINIT reads 1 as well."""

    def __init__(self):
        self.builds: list[tuple[int, int, bool]] = []

    def add(self, first: int, last: int, reinit: bool) -> None:
        self.builds.append((first, last, reinit))

    def busy(self, cycle: int) -> int:
        return int(any(first <= cycle <= last for first, last, _ in self.builds))

    def reinit(self, cycle: int) -> int:
        return int(any(first <= cycle <= last for first, last, reinit in self.builds if reinit))

    def describe(self) -> str:
        return ", ".join(f"{'REINIT' if reinit else 'reset'} build busy in {first} to {last}" for first, last, reinit in self.builds)


def check_reads(schedule: Schedule, expected: Expected, problems: list[str], what: str) -> None:
    for setup, transfer in schedule.reads(ADDR_STATUS):
        busy = transfer.value & STATUS_INIT_BUSY
        if transfer.error or busy != expected.busy(setup):
            problems.append(
                f"{what}: STATUS read with setup cycle {setup} gave INIT_BUSY {busy} and PSLVERR {transfer.error}, "
                f"expected INIT_BUSY {expected.busy(setup)} ({expected.describe()})"
            )
    for setup, transfer in schedule.reads(ADDR_CTRL):
        reinit = transfer.value & CTRL_REINIT
        if transfer.error or reinit != expected.reinit(setup):
            problems.append(
                f"{what}: CTRL read with setup cycle {setup} gave REINIT {reinit} and PSLVERR {transfer.error}, "
                f"expected {expected.reinit(setup)} ({expected.describe()})"
            )
    for access, transfer in sorted(schedule.items.items()):
        if transfer.write and transfer.error:
            problems.append(f"{what}: the write of 0x{transfer.data:x} to 0x{transfer.address:03x} in cycle {access} returned PSLVERR")


def probe_edge(schedule: Schedule, edge: int, phase: int) -> None:
    """STATUS reads around the cycle in which INIT_BUSY changes. One port
    cannot read in two adjacent cycles, so phase 0 reads edge-1 and edge+1
    and phase 1 reads edge-2 and edge, and the two runs together pin the edge."""
    schedule.read(edge - 1 - phase, ADDR_STATUS)
    schedule.read(edge + 1 - phase, ADDR_STATUS)


def irq_rises(port: RegisterPort, first: int, last: int) -> list[int]:
    return [cycle for cycle in range(first, last + 1) if port.irq.get(cycle) and not port.irq.get(cycle - 1)]


async def release_reset(env: Env) -> int:
    """Reset without waiting for the build, and return its first cycle with i_rst_n high."""
    env.reset_done.clear()
    env.budget += env.init_budget()
    env.reset_cycles = 2
    await env.reset_done.wait()
    env.raise_error()
    return env.release_cycle


def end_reset_build(env: Env, watch: PortWatch, release: int, end: int, what: str) -> None:
    """What Env.wait_init does at the end of the reset build, for a test that
    cannot poll STATUS there: o_req_ready stays low up to the end."""
    watch.ready_low(release + 1, end - 1, what)
    if env.first_ready_cycle is not None and env.first_ready_cycle < end:
        env.fail(f"{what}: o_req_ready rose at cycle {env.first_ready_cycle}, before INIT_BUSY fell in cycle {end}")
    env.initializing = False
    env.first_ready_cycle = None
    env.last_progress = env.cycle


async def check_pool(env: Env, what: str) -> None:
    """Free counts, then every block allocated against the model and nothing more."""
    await env.check_free_counts()
    await drain_pool(env)
    refused = [env.send(Request(Op.ALLOC, order=order), order % env.streams) for order in range(env.build.max_order)]
    await env.settle()
    for ticket in refused:
        if ticket.status != Status.NO_SPACE or ticket.expected_status != Status.NO_SPACE:
            env.fail(f"{what}: {ticket.request.describe()} on the drained pool returned {ticket.status}, the model {ticket.expected_status}")
    await env.check_free_counts()


async def rebuild_written(env: Env, port: RegisterPort, regs: RegisterModel, what: str) -> None:
    """A REINIT on the drained pool, which must build the ranges held in the registers."""
    effects = regs.write(CTRL, CTRL_REINIT, 0xF, env.model)
    if not effects.get("taken"):
        raise TestbenchError(f"{what}: the model ignores a REINIT after the build ended")
    env.budget += env.init_budget()
    transfer = await port.access(ADDR_CTRL, write=True, data=CTRL_REINIT)
    if transfer.error:
        env.fail(f"{what}: the REINIT write of cycle {transfer.cycle} returned PSLVERR")
    env.note_reinit(transfer.cycle)
    env.scoreboard.model = regs.build_model()
    await env.wait_init()
    regs.init_done()
    await check_pool(env, what)


def register_model(env: Env) -> RegisterModel:
    build = env.build
    return RegisterModel(build.num_pages, build.max_order, build.num_streams, build.num_rsv, build.rsp_slots, build.reserved)


class BuildRun:
    """One reset with its APB schedule, the builds the specification gives
    for it and the INIT_DONE events that they raise."""

    def __init__(self, env: Env, port: RegisterPort, watch: PortWatch, what: str):
        self.env = env
        self.port = port
        self.watch = watch
        self.what = what
        self.regs = register_model(env)
        self.schedule = Schedule()
        self.expected = Expected()
        self.marks: dict[int, Callable[[], None]] = {}
        self.events: list[int] = []
        self.clears: list[int] = []
        self.problems: list[str] = []
        self.edges: dict[str, int] = {}
        # CTRL is read after each REINIT write once the edge probes are placed
        self.ctrl_reads: list[int] = []

    def probe(self, label: str, edge: int, phase: int) -> None:
        probe_edge(self.schedule, edge, phase)
        self.edges[label] = edge

    def edge_reads(self) -> dict[str, tuple[set[int], set[int]]]:
        """For every probed edge, the offsets among -1 and 0 that a STATUS read
        saw, and those that a write in the schedule makes impossible to read."""
        setups = {setup for setup, _ in self.schedule.reads(ADDR_STATUS)}
        writes = [access for access, transfer in self.schedule.items.items() if transfer.write]
        result = {}
        for label, edge in self.edges.items():
            seen = {offset for offset in (-1, 0) if edge + offset in setups}
            blocked = {offset for offset in (-1, 0) if any(abs(edge + offset + 1 - access) < 2 for access in writes)}
            result[label] = (seen, blocked)
        return result

    def place_writes(self, access: int, transfers: list[Transfer]) -> int:
        for transfer in transfers:
            self.regs.write(transfer.address, transfer.data, transfer.strobe, self.env.model)
        return self.schedule.writes_from(access, transfers)

    def first_free(self, access: int) -> int:
        while not self.schedule.free(access):
            access += 1
        return access

    def clear_done(self, access: int) -> int:
        """W1C of INIT_DONE at the first free access from the one given."""
        access = self.first_free(access)
        self.schedule.write(access, Transfer(IRQ_STATUS, write=True, data=IRQ_INIT_DONE))
        self.clears.append(access)
        return access

    def reinit(self, access: int, build_end: Optional[int]) -> Optional[int]:
        """CTRL.REINIT with its access in the cycle given. build_end is the
        first cycle with INIT_BUSY 0 of the build that runs, and the access
        cycle decides. Returns the end of the new build, or None if the
        write is ignored."""
        env = self.env
        self.schedule.write(access, Transfer(ADDR_CTRL, write=True, data=CTRL_REINIT))
        if build_end is not None and access >= build_end:
            self.regs.init_done()
        taken = self.regs.write(CTRL, CTRL_REINIT, 0xF, env.model)["taken"]
        self.schedule.read(access + 1, ADDR_STATUS)
        self.ctrl_reads.append(access + 3)
        if not taken:
            env.dut._log.info("%s: REINIT in cycle %d, ignored", self.what, access)
            return None
        length = reinit_build_cycles(env.build, self.regs.build_ranges)
        self.expected.add(access + 1, access + length, True)
        reason = f"quiet streams and an idle engine at the REINIT write of cycle {access}"
        pool = self.regs.build_model()

        # The environment times the build from the pool of the scoreboard's model
        def start() -> None:
            env.note_reinit(access, (0, reason))
            env.scoreboard.model = pool

        self.marks[access] = start
        env.budget += env.init_budget()
        env.dut._log.info("%s: REINIT in cycle %d, taken, INIT_BUSY 1 in %d to %d", self.what, access, access + 1, access + length)
        self.events.append(access + length + 1)
        return access + length + 1

    async def run(self, last: int) -> None:
        """Run the schedule, then watch o_irq up to cycle last."""
        env = self.env
        for setup in self.ctrl_reads:
            while not self.schedule.read(setup, ADDR_CTRL):
                setup += 1
        await self.schedule.run(self.port, self.marks)
        while env.cycle < last:
            await RisingEdge(env.dut.i_clk)
            env.raise_error()
        check_reads(self.schedule, self.expected, self.problems, self.what)
        reads = " ".join(f"{setup}:{t.value & STATUS_INIT_BUSY}" for setup, t in self.schedule.reads(ADDR_STATUS))
        env.dut._log.info("%s: INIT_BUSY by setup cycle %s (%s)", self.what, reads, self.expected.describe())

    def check_events(self, first: int, last: int) -> None:
        """o_irq, with only INIT_DONE enabled, rises once for every build end
        and for nothing else. Every event after the first has a clear of the
        bit before it."""
        rises = irq_rises(self.port, first, last)
        wanted = [event + IRQ_RISE_AFTER_EVENT for event in self.events]
        if rises != wanted:
            self.problems.append(
                f"{self.what}: o_irq rose in cycles {rises} with only INIT_DONE enabled, expected {wanted} "
                f"from INIT_DONE events in {self.events} ({self.expected.describe()}, INIT_DONE cleared in {self.clears})"
            )

    def stop_on_problems(self) -> None:
        """Fail on what the run saw so far, before the pool is drained, so a
        wrong build is reported by its reads and not by a later response."""
        for problem in self.problems:
            self.env.dut._log.error("%s", problem)
        if self.problems:
            more = f" and {len(self.problems) - 1} more" if len(self.problems) > 1 else ""
            self.env.fail(f"reads or events differ from the specification: {self.problems[0]}{more}")

    async def check_ranges(self) -> None:
        regs = self.regs
        for index in range(self.env.build.num_rsv):
            for address in (ADDR_RSV_BASE + 4 * index, ADDR_RSV_COUNT + 4 * index):
                value = await self.port.read(address)
                if value != regs.expected(address, self.env.model):
                    self.problems.append(f"{self.what}: {regs.name(address)} reads 0x{value:x}, expected 0x{regs.expected(address, self.env.model):x}")


async def reinit_in_reset_build(env: Env, port: RegisterPort, watch: PortWatch, place: int, written, first_only: bool, phase: int, what: str) -> BuildRun:
    """A reset, the ranges written from the first APB access on, and a
    REINIT with its access in cycle place of the build after the reset,
    counted from the first cycle with i_rst_n high. The REINIT finds
    INIT_BUSY at 1 and must change nothing. In phase 1 every stream
    presents an ALLOC through the build, and phase 0 runs on quiet streams,
    so a wrong build shows first in the reads and not in a response."""
    build = env.build
    run = BuildRun(env, port, watch, what)
    release = await release_reset(env)
    run.regs.reset_in_build()
    end = reset_build_end(build, release)
    run.expected.add(release, end - 1, False)
    run.events.append(end)
    held = [env.send(Request(Op.ALLOC, order=0, gap=0), stream) for stream in range(env.streams)] if phase else []

    # The moved ranges, the interrupt enable and the REINIT
    enable = Transfer(IRQ_ENABLE, write=True, data=IRQ_INIT_DONE)
    writes = range_writes(written, [0] if first_only else None)
    if first_only:
        writes = [w for w in writes if w.address != ADDR_RSV_BASE]
    before = writes if first_only else [enable] + writes
    ready_at = run.place_writes(release + FIRST_ACCESS, before)
    write_at = release + place
    if write_at < ready_at:
        raise TestbenchError(f"{what}: the writes before the REINIT run to cycle {ready_at - 2}, after the REINIT of cycle {write_at}")
    if run.reinit(write_at, end) is not None:
        raise TestbenchError(f"{what}: the model takes a REINIT in the build after reset")
    if first_only:
        access = run.first_free(write_at + 2)
        run.place_writes(access, [enable])
        if access >= end - IRQ_RISE_AFTER_EVENT:
            raise TestbenchError(f"{what}: IRQ_ENABLE written in cycle {access}, too late for the INIT_DONE of cycle {end}")

    # The fall, one INIT_DONE, and no second one as long as a restarted build would take
    run.probe("reset build", end, phase)
    run.clear_done(end + 6)
    window = end + reinit_build_cycles(build, written) + 40
    run.schedule.read(window - 2, ADDR_STATUS)
    await run.run(window)
    run.check_events(release, window)
    run.stop_on_problems()
    end_reset_build(env, watch, release, end, what)
    await env.settle()
    for ticket in held:
        if ticket.accept_cycle < end:
            run.problems.append(f"{what}: {ticket.request.describe()} accepted at cycle {ticket.accept_cycle}, before INIT_BUSY fell in cycle {end}")
    value = await port.read(IRQ_STATUS)
    if value & IRQ_INIT_DONE:
        run.problems.append(f"{what}: IRQ_STATUS reads 0x{value:x} after INIT_DONE was cleared, so a second build ended")
    run.regs.init_done()
    await run.check_ranges()
    run.stop_on_problems()

    # The parameter pool, then the written ranges at the next REINIT
    await check_pool(env, what + ", pool of the parameters")
    await rebuild_written(env, port, run.regs, what + ", REINIT after the build")
    return run


async def reinit_across_fall(
    env: Env, port: RegisterPort, watch: PortWatch, after_reinit: bool, place: Optional[int], ranges: tuple, phase: int, what: str
) -> BuildRun:
    """A REINIT with its access place cycles from the first cycle with
    INIT_BUSY 0 after a build, on quiet streams, or no REINIT with place
    None. The build is the one after a reset, or with after_reinit one
    started by a REINIT after it. Range 0 moves while that build runs."""
    build = env.build
    first, second = ranges
    run = BuildRun(env, port, watch, what)
    if after_reinit:
        await env.reset()
        release = env.release_cycle
        run.regs.reset()
        start = reset_build_end(build, release) + AFTER_BUILD_START
        # INIT_DONE of the reset build is cleared before it is enabled
        before = [Transfer(IRQ_STATUS, write=True, data=IRQ_INIT_DONE), Transfer(IRQ_ENABLE, write=True, data=IRQ_INIT_DONE)]
        before += range_writes(first)
        run.place_writes(start - 2 * len(before) - 2, before)
        watch_from = start
        end = run.reinit(start, None)
        run.place_writes(run.first_free(start + 5), range_writes(second, [0]))
    else:
        release = await release_reset(env)
        run.regs.reset_in_build()
        end = reset_build_end(build, release)
        run.expected.add(release, end - 1, False)
        run.events.append(end)
        watch_from = release
        run.place_writes(release + FIRST_ACCESS, [Transfer(IRQ_ENABLE, write=True, data=IRQ_INIT_DONE)] + range_writes(second))

    # The REINIT at the fall, and the end of what follows
    last_end = end
    if place is None:
        run.probe("first build", end, phase)
    else:
        later = run.reinit(end + place, end)
        if later is not None:
            run.clear_done(end + place + 5)
            run.probe("REINIT build", later, phase)
            last_end = later
    run.clear_done(last_end + 6)
    window = last_end + reinit_build_cycles(build, run.regs.ranges) + 40
    run.schedule.read(window - 2, ADDR_STATUS)
    await run.run(window)
    run.check_events(watch_from, window)
    run.stop_on_problems()
    if not after_reinit:
        end_reset_build(env, watch, release, end, what)
    for first_busy, last_busy, reinit in run.expected.builds:
        if reinit:
            watch.ready_low(first_busy, last_busy, what)
    value = await port.read(IRQ_STATUS)
    if value & IRQ_INIT_DONE:
        run.problems.append(f"{what}: IRQ_STATUS reads 0x{value:x} after INIT_DONE was cleared, so another build ended")
    run.regs.init_done()
    await run.check_ranges()
    run.stop_on_problems()

    # The pool of the last build, and the moved range at a REINIT if it was not taken
    env.scoreboard.model = run.regs.build_model()
    await check_pool(env, what + f", pool of {run.regs.build_ranges}")
    if run.regs.build_ranges != run.regs.ranges:
        await rebuild_written(env, port, run.regs, what + ", REINIT after the build")
    return run


def check_pinned(runs: list[BuildRun], what: str) -> None:
    """The runs of one case together must read STATUS in the cycle before
    every probed edge and in the edge itself, where no write is in the way."""
    labels = {label for run in runs for label in run.edges}
    for label in sorted(labels):
        seen: set[int] = set()
        blocked: set[int] = set()
        for run in runs:
            if label in run.edges:
                edge_seen, edge_blocked = run.edge_reads()[label]
                seen |= edge_seen
                blocked |= edge_blocked
        missing = {-1, 0} - seen - blocked
        if missing:
            raise TestbenchError(f"{what}: the {label} edge was not read at offsets {sorted(missing)}, so its cycle is not pinned")


async def reset_build_placements(dut, seed: int, name: str, places: Callable[[int, int], list[tuple[int, bool, str]]]) -> None:
    env = await Env.create(dut, seed=seed, budget=200_000, name=name)
    watch = PortWatch(env)
    port = RegisterPort(env, seed + 1)
    build = env.build
    rng = random.Random(seed + 2)
    clear = init_clear_cycles(build.num_pages)
    steps = walk_cycles(build, build_parameters(build))
    runs = 0
    for place, first_only, phase_name in places(clear, steps):
        written = moved_ranges(build, rng, first_only)
        case = []
        for phase in (0, 1):
            what = f"REINIT in cycle s+{place} ({phase_name}) of the reset build, ranges {written}, probe phase {phase}"
            dut._log.info("%s", what)
            case.append(await reinit_in_reset_build(env, port, watch, place, written, first_only, phase, what))
            runs += 1
        check_pinned(case, f"REINIT in cycle s+{place}")
    dut._log.info("%d runs, every REINIT ignored as the specification gives", runs)
    await env.restart()
    await env.finish()


@tkv_test()
async def test_reinit_in_reset_clear(dut):
    """CTRL.REINIT written in the RAM clear of the build after reset, with
    moved ranges written before it: at the earliest access after the count
    of range 0, in the middle and the last cycle of the clear, and in the
    busy-flag cycles that follow. Each is ignored."""

    def places(clear: int, steps: int) -> list[tuple[int, bool, str]]:
        return [
            (FIRST_ACCESS + 2, True, "earliest, after RSV_COUNT_0"),
            (CLEAR_START + clear // 2, False, "middle of the clear"),
            (CLEAR_START + clear - 1, False, "last cycle of the clear"),
            (CLEAR_START + clear + 1, False, "busy flags after the clear"),
        ]

    await reset_build_placements(dut, 721, "reinit in the reset clear", places)


@tkv_test()
async def test_reinit_in_reset_walk(dut):
    """CTRL.REINIT written in the walk of the build after reset, at its first,
    middle and last cycle, with moved ranges written before it. Each is ignored."""

    def places(clear: int, steps: int) -> list[tuple[int, bool, str]]:
        walk = CLEAR_START + clear + WALK_AFTER_CLEAR
        return [
            (walk, False, "first cycle of the walk"),
            (walk + steps // 2 + 1, False, "middle of the walk"),
            (walk + steps - 1, False, "last cycle of the walk"),
        ]

    await reset_build_placements(dut, 722, "reinit in the reset walk", places)


@tkv_test()
async def test_reinit_in_reset_drain(dut):
    """CTRL.REINIT written after the walk of the build after reset: in the
    cycle that ends the walk, in the drain and in the last cycle with
    INIT_BUSY 1, with moved ranges written before it. Each is ignored."""

    def places(clear: int, steps: int) -> list[tuple[int, bool, str]]:
        walk_end = CLEAR_START + clear + WALK_AFTER_CLEAR + steps
        return [
            (walk_end, False, "cycle that ends the walk"),
            (walk_end + 1 + DRAIN_CYCLES // 2, False, "middle of the drain"),
            (walk_end + DRAIN_CYCLES, False, "last cycle with INIT_BUSY 1"),
        ]

    await reset_build_placements(dut, 723, "reinit in the reset drain", places)


@tkv_test()
async def test_reinit_across_busy_fall(dut):
    """CTRL.REINIT on quiet streams with its access in the last cycle with
    INIT_BUSY 1, in the first with 0 (its setup in the last with 1) and one
    cycle later, after the reset build and after a REINIT build, each beside
    runs without the write that pin the fall. The access cycle decides, so
    the first is ignored and the others start a build with W = 0."""
    env = await Env.create(dut, seed=724, budget=300_000, name="reinit across the busy fall")
    watch = PortWatch(env)
    port = RegisterPort(env, 7241)
    build = env.build
    rng = random.Random(7242)
    first = moved_ranges(build, rng)
    second = moved_ranges(build, rng)
    second = [second[0]] + first[1:]
    if walk_cycles(build, second) == walk_cycles(build, first):
        second = [(second[0][0], second[0][1] + 3)] + first[1:]
    runs = 0
    for after_reinit in (False, True):
        for place in (None, -1, 0, 1):
            case = []
            kind = "a REINIT build" if after_reinit else "the reset build"
            where = "no REINIT" if place is None else f"REINIT access {place:+d} from the first cycle with INIT_BUSY 0"
            for phase in (0, 1):
                what = f"{where} after {kind}, probe phase {phase}"
                dut._log.info("%s", what)
                case.append(await reinit_across_fall(env, port, watch, after_reinit, place, (first, second), phase, what))
                runs += 1
            check_pinned(case, f"{where} after {kind}")
    dut._log.info("%d runs, each as the specification gives", runs)
    await env.restart()
    await env.finish()
