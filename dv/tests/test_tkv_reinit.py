"""The allocation turn, fairness and the port hold across CTRL.REINIT."""

from __future__ import annotations

import random
from typing import Optional

import cocotb
from cocotb.triggers import RisingEdge

from tkv_apb import RegisterPort
from tkv_env import ALLOCATING, BATCH_MAX, Env, Request, TestbenchError, Ticket, tkv_test
from tkv_model import BuddyModel, Op, Status
from tkv_targets import idle_drain_bound, level1_word_refill, turn_hold_bound
from tkv_traffic import StreamSource, order_weights

ADDR_CTRL = 0x00C
CTRL_REINIT = 1 << 0

# The turn is taken from the registered inputs, the grant and one FREE
# granted in the cycle in which a wait starts
TURN_START_CYCLES = 3

# A rebuild is written this long before it is wanted, so that the APB access
# can be placed on its cycle
WRITE_LEAD = 16


class Rebuilds:
    """CTRL.REINIT writes on chosen cycles, with the stop of acceptance
    checked from the ports and the cycles that H leaves out."""

    def __init__(self, env: Env, seed: int):
        self.env = env
        self.port = RegisterPort(env, seed)
        # (write cycle, first cycle with a ready after the rebuild)
        self.windows: list[tuple[int, int]] = []
        self.last_write: Optional[int] = None

    def start(self, at: int):
        return cocotb.start_soon(self.port.write(ADDR_CTRL, CTRL_REINIT, at=at))

    def written(self, cycle: int) -> None:
        """Requests accepted up to the write ran on the old pool, and the
        reserved ranges are unchanged, so the new pool is the build's."""
        env = self.env
        build = env.build
        env.budget += env.init_budget()
        env.note_reinit(cycle)
        env.scoreboard.model = BuddyModel(build.num_pages, build.max_order, reserved=build.reserved)
        self.last_write = cycle

    async def finish(self, write: int, what: str) -> int:
        """Wait for the pool, check that no stream was ready or accepted from
        the cycle after the write until the last STATUS read of INIT_BUSY 1,
        and return the first cycle after that with any ready high. A ready
        may wait for a valid, so with nothing presenting the rebuild ends
        for H in the cycle after that read."""
        env = self.env
        timed = len(env.init_cycles)
        await env.wait_init()
        if len(env.init_cycles) == timed:
            env.fail(f"{what}: the rebuild after the REINIT write of cycle {write} was not timed")
        last_busy = env.init_last_busy
        if last_busy is None:
            env.fail(f"{what}: no STATUS read saw INIT_BUSY 1 after the REINIT write of cycle {write}")
        for cycle in range(write + 1, last_busy + 1):
            ready = self.port.req_ready.get(cycle)
            if ready != 0:
                env.fail(f"{what}: o_req_ready {ready} in cycle {cycle}, inside the rebuild written at cycle {write}")
        early = [t for t in env.scoreboard.history if t.accept_cycle is not None and write < t.accept_cycle <= last_busy]
        if early:
            env.fail(f"{what}: {early[0].request.describe()} accepted at cycle {early[0].accept_cycle}, inside the rebuild written at cycle {write}")
        start = env.cycle
        cycle = last_busy + 1
        while True:
            while cycle not in self.port.req_ready:
                if env.cycle - start > env.init_budget():
                    env.fail(f"{what}: no stream was ready within {env.init_budget()} cycles of the end of the rebuild")
                await RisingEdge(env.dut.i_clk)
                env.raise_error()
            if self.port.req_ready[cycle]:
                break
            if not presenting(env, cycle):
                cycle = last_busy + 1
                break
            cycle += 1
        self.windows.append((write, cycle))
        env.last_progress = env.cycle
        env.dut._log.info("%s: first ready in cycle %d, %d cycles after the last STATUS read of INIT_BUSY 1", what, cycle, cycle - last_busy)
        return cycle

    def left_out(self, first: int, last: int) -> int:
        """Cycles from first up to last that H does not count."""
        return sum(max(0, min(resume, last) - max(write, first)) for write, resume in self.windows)


def presenting(env: Env, cycle: int) -> bool:
    """Some stream presented a request in the given cycle."""
    if any(driver.current is not None and driver.current.present_cycle <= cycle for driver in env.drivers):
        return True
    for ticket in reversed(env.scoreboard.history):
        if ticket.accept_cycle is None or ticket.accept_cycle < cycle:
            break
        if ticket.present_cycle is not None and ticket.present_cycle <= cycle:
            return True
    return False


def turn_holds(env: Env, rebuilds: Rebuilds, since: int) -> list[tuple[int, Ticket, int]]:
    """Counted hold of every allocation accepted from the given cycle on, as
    (hold, ticket, cycle the turn was taken). The turn is taken no earlier
    than the presentation and the cycle after the previous allocation's
    acceptance, because a REINIT does not restart the turn and no other
    allocation is accepted while one holds it. Cycles from a write until
    acceptance resumes and cycles with the stream's own oldest response
    held are left out."""
    holds = []
    previous = None
    for ticket in sorted((t for t in env.scoreboard.history if t.accept_cycle is not None), key=lambda t: t.sequence):
        if ticket.request.op not in ALLOCATING:
            continue
        if ticket.accept_cycle >= since and ticket.present_cycle is not None:
            start = ticket.present_cycle if previous is None else max(ticket.present_cycle, previous + 1)
            own = sum(1 for cycle in ticket.own_held_cycles if cycle >= start and not rebuilds.left_out(cycle, cycle + 1))
            hold = ticket.accept_cycle - start - own - rebuilds.left_out(start, ticket.accept_cycle)
            holds.append((hold, ticket, start))
        previous = ticket.accept_cycle
    return holds


async def quiet_engine(env: Env) -> None:
    """Nothing outstanding, and long enough since the last response for every
    map, queue and the order table to have settled."""
    await env.settle()
    await env.wait_idle()
    await env.cycles(idle_drain_bound(env.build.num_pages))


class OwnBlocks(StreamSource):
    """Allocations on every stream, each stream freeing blocks that it got
    since the last REINIT."""

    def __init__(self, env: Env, rebuilds: Rebuilds, seed: int):
        self.env = env
        self.rebuilds = rebuilds
        self.rng = random.Random(seed)
        self.owned: list[list[tuple[int, int]]] = [[] for _ in range(env.streams)]
        self.weights = order_weights(env.build.max_order)

    def on_response(self, ticket: Ticket) -> None:
        write = self.rebuilds.last_write
        if ticket.status != Status.OK or ticket.request.op == Op.FREE or (write is not None and ticket.accept_cycle <= write):
            return
        self.owned[ticket.stream].extend((page, ticket.request.order) for page in ticket.pages)

    def forget(self) -> None:
        for owned in self.owned:
            owned.clear()

    def source(self, stream: int) -> Request:
        rng = self.rng
        owned = self.owned[stream]
        if owned and rng.random() < 0.35:
            page, order = owned.pop(rng.randrange(len(owned)))
            return Request(Op.FREE, order=order, page=page, gap=0)
        order = rng.choices(range(len(self.weights)), self.weights)[0]
        if rng.random() < 0.3:
            return Request(Op.BATCH, order=order, count=rng.randint(2, 6), gap=0)
        return Request(Op.ALLOC, order=order, gap=0)


@tkv_test()
async def test_reinit_turn_fairness(dut):
    """Every stream presents allocations and FREEs back to back, and
    CTRL.REINIT is written on cycles spread over the grant pipeline. At most
    NUM_STREAMS - 1 allocations of other streams may be accepted while one
    waits, counted on through each rebuild, and every allocation must be
    accepted within H of taking the turn with the rebuilds left out."""
    env = await Env.create(dut, seed=901, budget=60_000, name="reinit turn fairness")
    build = env.build
    rng = random.Random(9011)
    rebuilds = Rebuilds(env, 9012)
    traffic = OwnBlocks(env, rebuilds, 9013)
    env.set_backpressure([1.0] * env.streams)
    since = env.cycle

    rounds = 6
    spanned = 0
    widest = 0
    for index in range(rounds):
        traffic.start()
        await env.cycles(rng.randrange(24, 64))
        write = env.cycle + WRITE_LEAD + index
        writer = rebuilds.start(write)
        await writer
        rebuilds.written(write)
        traffic.forget()
        presenting = [s for s, driver in enumerate(env.drivers) if driver.current is not None and driver.current.request.op in ALLOCATING]
        in_flight = [t for t in env.scoreboard.history if t.accept_cycle is not None and t.accept_cycle <= write and (t.response_cycle is None or t.response_cycle > write)]
        what = f"round {index}, REINIT written at cycle {write}"
        resume = await rebuilds.finish(write, what)
        await env.cycles(rng.randrange(80, 160))
        traffic.stop()
        await env.settle()
        spanning = [t for t in env.scoreboard.history if t.request.op in ALLOCATING and t.present_cycle is not None and t.present_cycle <= write < t.accept_cycle]
        spanned += len(spanning)
        widest = max(widest, len({t.stream for t in in_flight}))
        dut._log.info(
            "%s: %d requests in flight on streams %s, allocations presenting on streams %s, acceptance resumed at cycle %d, "
            "%d allocations presented before the write and accepted after it",
            what,
            len(in_flight),
            sorted({t.stream for t in in_flight}),
            presenting,
            resume,
            len(spanning),
        )
    if not spanned:
        env.fail("no allocation presented before a REINIT write was accepted after it, so the turn across a rebuild was not exercised")
    if widest < min(2, env.streams):
        env.fail(f"no REINIT write met requests in flight on two streams, at most {widest}")

    # H with a wait at every order, the slowest refill and the order table
    bound = turn_hold_bound(env.streams, build.max_order, [level1_word_refill(build.num_pages)] * build.max_order, table=True)
    holds = turn_holds(env, rebuilds, since)
    for hold, ticket, start in holds:
        env.measure(
            "turn hold",
            hold,
            bound,
            f"{ticket.request.describe()} on stream {ticket.stream}, turn from cycle {start}, accepted at cycle {ticket.accept_cycle}, "
            f"rebuilds {rebuilds.windows}",
        )
    across = [hold for hold, ticket, start in holds if rebuilds.left_out(start, ticket.accept_cycle)]
    dut._log.info("%d allocations timed, %d across a rebuild, longest hold %d and across %s, bound %d", len(holds), len(across), max(h for h, _, _ in holds), max(across, default=None), bound)
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_reinit_turn_among_free_flood(dut):
    """On a settled engine one stream presents an allocation that needs
    nothing but the stocked queues, every other stream presents FREEs that
    fail decoding back to back, and CTRL.REINIT is written a few cycles
    before or after the allocation rises. The allocation waits for nothing
    before the write and, on the fresh pool, nothing after the rebuild, so
    it must be accepted within 3 + (NUM_STREAMS - 1) counted cycles of
    taking the turn."""
    env = await Env.create(dut, seed=902, budget=80_000, name="reinit turn among free flood")
    build = env.build
    rng = random.Random(9021)
    rebuilds = Rebuilds(env, 9022)
    env.set_backpressure([1.0] * env.streams)
    bound = TURN_START_CYCLES + env.streams - 1

    def flood(stream: int) -> Request:
        if rng.random() < 0.5:
            return Request(Op.FREE, order=rng.randrange(build.max_order), page=build.num_pages + rng.randrange(1 << 16), gap=0)
        order = rng.randrange(1, build.max_order)
        return Request(Op.FREE, order=order, page=(rng.randrange(build.num_pages >> order) << order) + 1, gap=0)

    offsets = (-3, 0, 1, 2)
    rounds = 0
    spanned = 0
    freed_before = []
    for index, offset in enumerate(offsets * 2):
        owner = (index * 3) % env.streams
        await quiet_engine(env)
        model = env.model
        orders = [m for m in range(build.max_order) if model.capacity(m)]
        if not orders:
            env.fail("the fresh pool has no free block")
        order = rng.choice(orders)
        request = Request(Op.ALLOC, order=order) if index % 2 == 0 else Request(Op.BATCH, order=order, count=rng.randint(1, min(BATCH_MAX, model.capacity(order))))

        # Flood from ten cycles ahead, then the allocation and the write
        present = env.cycle + WRITE_LEAD + 8
        write = present + offset
        writer = rebuilds.start(write)
        while env.cycle < present - 11:
            await env.cycles(1)
        for stream in range(env.streams):
            if stream != owner:
                env.drivers[stream].source = flood
        while env.cycle < present - 1:
            await env.cycles(1)
        if env.cycle != present - 1:
            raise TestbenchError(f"the allocation meant for cycle {present} was asked for at cycle {env.cycle}")
        request.gap = 0
        ticket = env.send(request, owner)
        await writer
        rebuilds.written(write)
        what = f"{request.describe()} on stream {owner} presented at cycle {present}, REINIT written at cycle {write}"
        resume = await rebuilds.finish(write, what)
        while ticket.accept_cycle is None:
            await env.cycles(1)
        for stream in range(env.streams):
            env.drivers[stream].source = None
        await env.settle()
        if ticket.expected_status != Status.OK:
            env.fail(f"{what}: the model answers {ticket.expected_status.name}, so the allocation had nothing to take")
        frees = [t for t in env.scoreboard.history if t.request.op == Op.FREE and t.accept_cycle is not None and resume <= t.accept_cycle < ticket.accept_cycle]
        freed_before.append(len(frees))
        rounds += 1
        if ticket.accept_cycle > write:
            spanned += 1
        dut._log.info(
            "%s: accepted at cycle %d, acceptance resumed at cycle %d, %d FREEs accepted from then until the allocation",
            what,
            ticket.accept_cycle,
            resume,
            len(frees),
        )
    if not spanned:
        env.fail("no allocation waited across a rebuild, so the turn across a REINIT was not exercised")

    for hold, ticket, start in turn_holds(env, rebuilds, 0):
        env.measure(
            "turn hold",
            hold,
            bound,
            f"{ticket.request.describe()} on stream {ticket.stream}, turn from cycle {start}, accepted at cycle {ticket.accept_cycle}, "
            f"rebuilds {rebuilds.windows[-2:]}",
        )
    dut._log.info("%d rounds, %d across a rebuild, FREEs accepted after the rebuild before the allocation %s", rounds, spanned, freed_before)
    await env.free_all()
    await env.finish()
