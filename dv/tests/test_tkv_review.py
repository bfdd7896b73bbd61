"""Top-level cases of the fourth design review."""

from __future__ import annotations

import random
from collections import deque

from tkv_env import BATCH_MAX, Env, Request, Ticket, tkv_test
from tkv_helpers import make_region, usable_region
from tkv_model import Op, Status
from tkv_targets import ALLOC_BOUND, free_bound
from tkv_traffic import drain_pool, top_blocks

# Drain time of one free map and the mark buffer of the order table, from
# the port-hold bound H of the interface
MAP_DRAIN_CYCLES = 16
TABLE_DRAIN_CYCLES = 144


def hold_bound(env: Env, order: int) -> int:
    """H for a request of the order that waits at every order from its own
    up, each for a free map drain, and for the order table. The tests keep
    at most 16 free blocks per order, so every free block is queued and no
    wait is a refill."""
    build = env.build
    previous = max(ALLOC_BOUND, free_bound(build.max_order))
    orders = build.max_order - order
    return 3 + (build.num_streams - 1) + orders * (previous + MAP_DRAIN_CYCLES) + previous + TABLE_DRAIN_CYCLES


def watch_presentation(env: Env, streams: list[int]) -> dict[int, int]:
    """First cycle in which each ticket of the streams was presented, by id."""
    first: dict[int, int] = {}
    for stream in streams:
        driver = env.drivers[stream]

        def present(present=driver.present):
            ticket = present()
            if ticket is not None and id(ticket) not in first:
                first[id(ticket)] = env.cycle
            return ticket

        driver.present = present
    return first


def watch_slots(env: Env) -> list[tuple[int, int, Ticket]]:
    """Requests outstanding on the stream at each acceptance, counted before
    the accepting edge, where a response taken at that edge still counts."""
    seen: list[tuple[int, int, Ticket]] = []
    scoreboard = env.scoreboard

    def on_accept(cycle: int, ticket: Ticket, accept=scoreboard.on_accept) -> None:
        seen.append((cycle, len(scoreboard.expected[ticket.stream]), ticket))
        accept(cycle, ticket)

    scoreboard.on_accept = on_accept
    return seen


def ordered(tickets: list[Ticket]) -> list[Ticket]:
    return sorted(tickets, key=lambda t: t.sequence)


def describe_run(tickets: list[Ticket]) -> str:
    parts = []
    for ticket in ordered(tickets):
        latency = ticket.latency if ticket.response_cycle is not None else None
        parts.append(
            f"{ticket.request.describe()} on stream {ticket.stream} accepted at {ticket.accept_cycle}, "
            f"expected {ticket.expected_status.name}, latency {latency}"
        )
    return "; ".join(parts)


async def free_blocks(env: Env, pages: list[int], order: int) -> None:
    for index, page in enumerate(pages):
        env.send(Request(Op.FREE, order=order, page=page), index % env.streams)
    await env.settle()
    for page in pages:
        if page not in env.model.free_blocks(order):
            env.fail(f"order-{order} block {page} is not free at its own order after its free")


@tkv_test()
async def test_free_behind_waiting_batch(dut):
    """Sixteen queued order-0 blocks, then on four streams a free that misses
    the queue, an allocation, a batch of 16 that waits for the walker and a
    second free right behind it."""
    env = await Env.create(dut, seed=91, budget=300_000, name="free behind waiting batch")
    build = env.build
    if env.streams < 4:
        dut._log.info("fewer than four streams, so the four requests follow each other on stream 0")

    for shift in range(4):
        if shift:
            await env.restart()
        await drain_pool(env)
        base = usable_region(env, 64)
        await make_region(env, base, 64, 0)

        # Sixteen free blocks at order 0 and nothing free elsewhere
        queued = [base + 2 * i + 1 for i in range(BATCH_MAX)]
        await free_blocks(env, queued, 0)
        counts = [env.model.free_count(m) for m in range(build.max_order)]
        if counts != [BATCH_MAX] + [0] * (build.max_order - 1):
            env.fail(f"setup left free counts {counts}, expected {BATCH_MAX} at order 0 only")
        first_page = base + 2 * BATCH_MAX + 1
        second_page = base + 2 * BATCH_MAX + 3
        for page in (first_page, second_page):
            if env.model.live.get(page) != 0 or env.model.live.get(page ^ 1) != 0:
                env.fail(f"order-0 block {page} and its buddy must both be live before the case")
        # Quiet cycles so that the walker has queued every free block
        await env.check_free_counts()
        await env.cycles(64)

        # One cycle apart on four streams, or back to back on one
        spread = env.streams >= 4
        lanes = [0, 1, 2, 3] if spread else [0, 0, 0, 0]
        gaps = [0, 1, 2, 3 + shift] if spread else [0, 0, 0, shift]
        requests = [
            Request(Op.FREE, order=0, page=first_page),
            Request(Op.ALLOC, order=0),
            Request(Op.BATCH, order=0, count=BATCH_MAX),
            Request(Op.FREE, order=0, page=second_page),
        ]
        tickets = []
        for request, stream, gap in zip(requests, lanes, gaps):
            request.gap = gap
            tickets.append(env.send(request, stream))
        await env.settle()

        first, alloc, batch, second = tickets
        detail = f"second free {shift} cycles late: " + describe_run(tickets)
        dut._log.info("%s", detail)
        env.expect(first, Status.OK)
        env.expect(second, Status.OK)
        if any(a.sequence > b.sequence for a, b in zip(tickets, tickets[1:])):
            dut._log.info("acceptance order differs from presentation, so the batch may not have waited for the walker")
        if batch.expected_status == Status.OK:
            env.measure("batch latency", batch.latency, ALLOC_BOUND, detail)
        if alloc.expected_status == Status.OK:
            env.measure("alloc latency", alloc.latency, ALLOC_BOUND, detail)
        for ticket in (first, second):
            env.measure("free latency", ticket.latency, free_bound(build.max_order), detail)
        await env.check_free_counts()

    await env.free_all()
    await env.finish()


@tkv_test()
async def test_alloc_among_free_flood(dut):
    """Streams 1 to 6 present frees back to back for a long burst while
    streams 0 and 7 take turns with allocations and batches."""
    env = await Env.create(dut, seed=92, budget=400_000, name="alloc among free flood")
    build = env.build
    top = build.max_order - 1
    rng = random.Random(921)
    last = env.streams - 1
    if env.streams >= 3:
        allocating = [0, last]
        flooding = list(range(1, last))
    else:
        allocating = [0]
        flooding = [last]
        dut._log.info("fewer than three streams, so stream %d frees and stream 0 allocates", last)
    await drain_pool(env)

    # Live order-0 and order-1 regions, with the buddies of every freed block kept live
    base_low = usable_region(env, 64)
    base_pairs = usable_region(env, 64, avoid=(base_low,))
    await make_region(env, base_low, 64, 0)
    await make_region(env, base_pairs, 64, 1)
    supply_low = [base_low + 2 * i + 1 for i in range(12)]
    burst_low = [base_low + 2 * i + 1 for i in range(12, 16)]
    supply_pairs = [base_pairs + 4 * i + 2 for i in range(10)]
    burst_pairs = [base_pairs + 4 * i + 2 for i in range(10, 16)]
    tops = [page for page in top_blocks(env) if not any(page <= b < page + (1 << top) for b in (base_low, base_pairs))]
    supply_top = tops[:8]
    # Frees inside the top blocks that stay live find no block starting at their page
    kept = tops[8:]
    await free_blocks(env, supply_low, 0)
    await free_blocks(env, supply_pairs, 1)
    await free_blocks(env, supply_top, top)

    # With the burst's frees in, no order may hold more than 16 free blocks
    added = {0: len(burst_low), 1: len(burst_pairs)}
    for order in range(build.max_order):
        if env.model.free_count(order) + added.get(order, 0) > BATCH_MAX:
            env.fail(f"order {order} has {env.model.free_count(order)} free blocks before the burst")
    await env.check_free_counts()
    await env.cycles(64)

    # The flood, with the valid frees spread over its first two thirds
    flood: deque[Request] = deque()
    valid = [(page, 0) for page in burst_low] + [(page, 1) for page in burst_pairs]
    rng.shuffle(valid)
    total = 1500
    places = set(rng.sample(range(total * 2 // 3), len(valid)))
    for index in range(total):
        if index in places:
            page, order = valid.pop()
        else:
            offset = rng.randrange(1, 1 << top)
            order = rng.randrange(min(top, (offset & -offset).bit_length()))
            page = rng.choice(kept) + offset
        flood.append(Request(Op.FREE, order=order, page=page, gap=0))

    # Allocations, one presented at a time, so each holds the turn from its first valid cycle
    plan: deque[Request] = deque()
    shapes = [(Op.ALLOC, 0, 0), (Op.ALLOC, 1, 0), (Op.BATCH, 0, 2), (Op.BATCH, 1, 2), (Op.ALLOC, 2, 0), (Op.BATCH, top, 1)]
    allocations_planned = 32
    spacing = total // allocations_planned
    for _ in range(allocations_planned):
        op, order, count = rng.choice(shapes)
        plan.append(Request(op, order=order, count=count, gap=rng.randrange(16, 40)))
    turn = {"index": 0, "since": 0}

    def flood_source(stream: int):
        # A lone stream puts an allocation between every few frees
        if stream in allocating:
            turn["since"] += 1
            if plan and turn["since"] >= spacing:
                turn["since"] = 0
                request = plan.popleft()
                request.gap = 0
                return request
        if not flood:
            env.drivers[stream].source = None
            return None
        return flood.popleft()

    def alloc_source(stream: int):
        if not plan:
            env.drivers[stream].source = None
            return None
        others = [s for s in allocating if s != stream]
        if allocating[turn["index"]] != stream or any(env.drivers[s].current is not None or env.drivers[s].queue for s in others):
            return None
        turn["index"] = (turn["index"] + 1) % len(allocating)
        return plan.popleft()

    first_valid = watch_presentation(env, allocating)
    start = len(env.scoreboard.history)
    for stream in flooding:
        env.drivers[stream].source = flood_source
    for stream in allocating:
        if stream not in flooding:
            env.drivers[stream].source = alloc_source
    await env.settle()

    tickets = env.scoreboard.history[start:]
    allocations = [t for t in tickets if t.request.op != Op.FREE]
    frees = [t for t in tickets if t.request.op == Op.FREE]
    if len(allocations) != allocations_planned or len(frees) != total:
        env.fail(f"{len(allocations)} allocations and {len(frees)} frees accepted, expected {allocations_planned} and {total}")
    flood_end = max(t.accept_cycle for t in frees)
    worst = None
    for ticket in allocations:
        hold = ticket.accept_cycle - first_valid[id(ticket)]
        bound = hold_bound(env, ticket.request.order)
        if worst is None or hold - bound > worst[0] - worst[1]:
            worst = (hold, bound, ticket)
    hold, bound, ticket = worst
    during = sum(t.accept_cycle <= flood_end for t in allocations)
    statuses = {status.name: sum(t.expected_status == status for t in allocations) for status in Status}
    dut._log.info(
        "%d frees over %d cycles, %d of %d allocations accepted during them, statuses %s, worst hold %d against H %d",
        len(frees),
        flood_end - frees[0].accept_cycle,
        during,
        allocations_planned,
        {k: v for k, v in statuses.items() if v},
        hold,
        bound,
    )
    env.measure(
        "allocation hold",
        hold,
        bound,
        f"{ticket.request.describe()} on stream {ticket.stream} presented at {first_valid[id(ticket)]} and accepted at {ticket.accept_cycle}",
    )
    await env.check_free_counts()
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_lone_stream_slots_full(dut):
    """One stream presents allocations back to back with its responses not
    taken, first on the fresh pool and then with a small order stocked."""
    env = await Env.create(dut, seed=93, budget=200_000, name="lone stream slots full")
    build = env.build
    slots = build.rsp_slots
    top = build.max_order - 1
    accepts = watch_slots(env)

    async def held_run(name: str, order: int, count: int) -> None:
        first = len(accepts)
        env.set_backpressure([0.0] + [1.0] * (env.streams - 1))
        tickets = [env.send(Request(Op.ALLOC, order=order, gap=0), 0) for _ in range(count)]
        await env.cycles(200)
        held = [t for t in tickets if t.accept_cycle is not None]
        env.set_backpressure([1.0] * env.streams)
        await env.settle()

        run = accepts[first:]
        over = [(cycle, outstanding) for cycle, outstanding, ticket in run if ticket.stream == 0 and outstanding >= slots]
        if over:
            cycle, outstanding = over[0]
            env.fail(f"{name}: stream 0 was accepted at cycle {cycle} with {outstanding} requests outstanding, RSP_SLOTS is {slots}")
        cycles = [t.accept_cycle for t in ordered(tickets)]
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        dut._log.info("%s: %d of %d accepted while responses were held, acceptance gaps %s", name, len(held), count, gaps)
        if len(held) < slots:
            dut._log.warning("%s: only %d of RSP_SLOTS %d were accepted with responses held", name, len(held), slots)
        taken = [t.taken_cycle for t in ordered(tickets)]
        if any(b <= a for a, b in zip(taken, taken[1:])) or not all(t.done for t in tickets):
            env.fail(f"{name}: responses were not each taken once in acceptance order: {taken}")

    # Fresh pool, at the smallest and the top order
    for order in sorted({0, top}):
        await held_run(f"fresh pool, order {order}", order, slots + 3)
    await env.check_free_counts()

    # Only order 0 has free blocks, at most 16, so every queue holds every free block
    await drain_pool(env)
    base = usable_region(env, 64)
    await make_region(env, base, 32, 0)
    stock = min(BATCH_MAX, slots + 4)
    await free_blocks(env, [base + 2 * i + 1 for i in range(stock)], 0)
    await env.check_free_counts()
    await env.cycles(64)
    start = len(env.scoreboard.history)
    await held_run(f"order 0 stocked with {stock}", 0, stock)
    for ticket in env.scoreboard.history[start:]:
        env.expect(ticket, Status.OK)

    await env.free_all()
    await env.finish()


@tkv_test()
async def test_lone_batch_after_repeat(dut):
    """A lone stream gets a repeat grant after a request that claims nothing
    at order 0, and the request taken on the repeat is a batch of 16 there,
    whose claim reaches the port a cycle late. The batch right behind it
    needs the same 16 queue entries, so it must wait at the port for the
    walker and still be answered within the bound after its acceptance."""
    env = await Env.create(dut, seed=97, budget=300_000, name="lone batch after repeat")

    # Forty free order-0 blocks with live buddies, nothing free above order 0
    await drain_pool(env)
    blocks = 40
    base = usable_region(env, 128)
    await make_region(env, base, 2 * blocks, 0)
    await free_blocks(env, [base + 2 * i + 1 for i in range(blocks)], 0)
    await env.check_free_counts()
    await env.cycles(64)

    # An allocation of order 1, then two batches of 16 at order 0, back to back
    start = len(env.scoreboard.history)
    env.send(Request(Op.ALLOC, order=1, gap=0), 0)
    for _ in range(2):
        env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
    await env.settle()
    tickets = env.scoreboard.history[start:]
    cycles = [t.accept_cycle for t in tickets]
    dut._log.info("accepted at cycles %s, latencies %s", cycles, [t.latency for t in tickets])
    for ticket in tickets[1:]:
        env.expect(ticket, Status.OK)

    await env.free_all()
    await env.finish()
