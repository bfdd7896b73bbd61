"""Queue refills by the walker and the requests that wait for them or meet them."""

from __future__ import annotations

import random
from collections import Counter
from dataclasses import dataclass
from typing import Optional

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import tkv_cover
from tkv_env import ALLOCATING, BATCH_MAX, Env, Request, Ticket, tkv_test
from tkv_helpers import (
    QUEUE_DEPTH,
    free_blocks,
    lane,
    make_live,
    make_region,
    ordered,
    present_at,
    quiet_engine,
    timeline,
    usable_region,
)
from tkv_model import Op, Status
from tkv_targets import (
    ALLOC_BOUND,
    DELAY_BOUND,
    MAP_DRAIN,
    free_bound,
    leaf_word_refill,
    level1_word_refill,
    turn_hold_bound,
)
from tkv_traffic import drain_pool, leaf_word_pool


class StarveWatch:
    """Reads the issue unit's count of early reads that probe a map the
    turn owner waits for, and its walker bubble. This is a cover only, and
    no expected value or check is taken from it."""

    def __init__(self, dut):
        self.dut = dut
        self.most = 0
        self.bubbles = 0
        # Changes of the orders that the turn owner waits for, as hex masks
        self.waits: list[str] = []
        self.task = cocotb.start_soon(self.run())

    async def run(self) -> None:
        issue = self.dut.u_issue
        previous = 0
        while True:
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()
            starve = int(issue.starve_r.value)
            bubble = int(issue.bubble_r.value)
            hungry = int(issue.hungry_r.value)
            self.most = max(self.most, starve)
            if not self.waits or self.waits[-1] != f"{hungry:x}":
                self.waits.append(f"{hungry:x}")
            if bubble and not previous:
                self.bubbles += 1
                tkv_cover.hit("walker.bubble")
            previous = bubble


def _early_frees_not_run(build) -> Optional[str]:
    half = build.num_pages // 2
    if build.num_streams < 2:
        return "frees on other streams need two streams or more"
    if any(count and half < base + count and base < build.num_pages for base, count in build.reserved):
        return "the upper half of the pool, where its frees lie, holds reserved pages"
    return None


@tkv_test(not_run=_early_frees_not_run)
async def test_refill_behind_early_frees(dut):
    """Two batches of 16 at order 0 on stream 0, the second of which needs a
    refill from one free page per leaf word, while the other streams free
    order-0 blocks with live buddies in every cycle. The batches are
    presented at six offsets into the run of frees. The frees accepted
    before the hold probe the map that the second batch waits for. The wait
    must stay within H, and every response must match the model."""
    env = await Env.create(dut, seed=91, budget=200_000, name="refill behind early frees")
    build = env.build
    half = build.num_pages // 2
    watch = StarveWatch(dut)

    # Order-0 blocks to free in the upper half, one free page per leaf word below it
    await drain_pool(env)
    await make_region(env, half, half, 0)
    scattered = await leaf_word_pool(env, half)
    if len(scattered) < 2 * BATCH_MAX:
        env.fail(f"only {len(scattered)} leaf words below page {half} could be given a free page")
    spare = list(range(half, build.num_pages, 2))
    bound = turn_hold_bound(env.streams, build.max_order, [leaf_word_refill(build.num_pages)], table=True)

    for offset in range(6):
        state = {"stop": False}

        def source(stream: int, state=state) -> Optional[Request]:
            if state["stop"] or not spare:
                env.drivers[stream].source = None
                return None
            return Request(Op.FREE, order=0, page=spare.pop(0), gap=0)

        for stream in range(1, env.streams):
            env.drivers[stream].source = source
        batches = [
            env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=offset), 0),
            env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0),
        ]
        while batches[-1].accept_cycle is None:
            await env.cycles(1)
        state["stop"] = True
        await env.settle()
        if not spare:
            env.fail("the frees ran out before the second batch was accepted")

        held = batches[-1]
        frees = [t for t in env.scoreboard.history if t.request.op == Op.FREE and t.stream != 0 and t.accept_cycle is not None]
        frees = [t for t in frees if batches[0].present_cycle <= t.accept_cycle <= held.accept_cycle]
        for ticket in batches + frees:
            env.expect(ticket, Status.OK)
        env.measure_turn_holds(batches, bound, f"offset {offset}")
        dut._log.info(
            "offset %d: second batch held %d cycles at the port, %d frees accepted around the hold, answered after %d cycles",
            offset,
            held.port_hold,
            len(frees),
            held.latency,
        )

        # The batches' blocks go back, so every offset starts from the same layout
        pages = [page for ticket in batches for page in ticket.pages]
        if sorted(pages) != scattered[: 2 * BATCH_MAX]:
            env.fail(f"the batches returned {sorted(pages)[:4]}, expected the lowest leaf-word pages {scattered[:4]}")
        for index, page in enumerate(pages):
            env.send(Request(Op.FREE, order=0, page=page), index % env.streams)
        await env.settle()
        await env.wait_idle()

    dut._log.info(
        "early reads of frees that probe a map the turn owner waits for: count peaked at %d of 4, %d walker bubbles started",
        watch.most,
        watch.bubbles,
    )
    await env.check_free_counts()
    await env.finish()


def _wait_grows_not_run(build) -> Optional[str]:
    if build.num_streams < 4 or build.max_order != 4 or build.num_pages != 1 << 12:
        return "the layout is drawn for 4,096 pages, MAX_ORDER 4 and four streams or more"
    return None


@tkv_test(not_run=_wait_grows_not_run)
async def test_refill_wait_grows(dut):
    """A batch of 16 at order 0 held for a refill there, while frees of the
    buddies of queued order-1 blocks and then of queued order-2 blocks take
    those queues apart, so the orders that the batch waits at can grow
    during one hold. Each order that joins the wait lets the frees accepted
    before it joined probe it. The wait must stay within H, and every
    response must match the model."""
    env = await Env.create(dut, seed=97, budget=200_000, name="refill wait grows")
    build = env.build
    watch = StarveWatch(dut)

    # 32 free blocks at orders 1 and 2, each with a live buddy, and one free
    # order-0 page in each of the 32 leaf words below them
    await drain_pool(env)
    second, first = 2048, 2560
    await make_region(env, second, 512, 2)
    await make_region(env, first, 256, 1)
    await leaf_word_pool(env, 2048)
    layout = [(1, first + 8 * i + 2) for i in range(32)] + [(2, second + 16 * i + 4) for i in range(32)]
    for index, (order, page) in enumerate(layout):
        env.send(Request(Op.FREE, order=order, page=page), index % env.streams)
    await env.settle()
    await env.wait_idle()

    # Buddies of the 16 queued blocks of each order. Streams 1 to 3 free at
    # order 1, and the others start at order 2 once five order-1 frees went.
    stages = [[(1, first + 8 * i) for i in range(8)], [(2, second + 16 * i) for i in range(16)]]
    lanes = {stream: (0 if stream <= 3 else 1) for stream in range(1, env.streams)}

    def source(stream: int) -> Optional[Request]:
        stage = stages[lanes[stream]]
        if lanes[stream] == 1 and len(stages[0]) > 3:
            return None
        if not stage:
            env.drivers[stream].source = None
            return None
        order, page = stage.pop(0)
        return Request(Op.FREE, order=order, page=page, gap=0)

    first_batch = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
    held = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
    while first_batch.accept_cycle is None:
        await env.cycles(1)
    watch.waits = []
    for stream in range(1, env.streams):
        env.drivers[stream].source = source
    await env.settle()

    tickets = [t for t in env.scoreboard.history if t.accept_cycle is not None and t.sequence >= first_batch.sequence]
    for ticket in tickets:
        env.expect(ticket, Status.OK)
    # Which orders the batch waits at is not seen from the ports, so H counts every order from 0 up
    refills = [leaf_word_refill(build.num_pages)] * build.max_order
    bound = turn_hold_bound(env.streams, build.max_order, refills, table=True)
    env.measure_turn_holds([first_batch, held], bound, "wait that grows over orders")
    dut._log.info(
        "second batch held %d cycles at the port, answered after %d cycles; orders the turn owner waited at, as "
        "masks: %s; early reads of frees that probe a map the turn owner waits for: count peaked at %d of 4, "
        "%d walker bubbles started",
        held.port_hold,
        held.latency,
        " ".join(watch.waits),
        watch.most,
        watch.bubbles,
    )
    await env.check_free_counts()
    await env.finish()


def late_frees(env: Env, tickets: list[Ticket]) -> list[str]:
    """Order-0 frees accepted from the third cycle of the turn of a held
    allocation among the tickets up to its acceptance. The turn start is taken
    as measure_turn_holds takes it."""
    history = [t for t in env.scoreboard.history if t.accept_cycle is not None]
    wanted = {id(t) for t in tickets}
    # A request that waits for nothing is accepted within this many cycles of the turn
    unheld = 3 + env.streams - 1
    found = []
    previous = None
    for ticket in sorted((t for t in history if t.request.op in (Op.ALLOC, Op.BATCH)), key=lambda t: t.sequence):
        if id(ticket) in wanted and ticket.present_cycle is not None:
            start = ticket.present_cycle if previous is None else max(ticket.present_cycle, previous + 1)
            if ticket.accept_cycle - start > unheld:
                found += [
                    f"{other.request.describe()} on stream {other.stream} at cycle {other.accept_cycle}, "
                    f"{other.accept_cycle - start} cycles into the turn of {ticket.request.describe()}"
                    for other in history
                    if other.request.op == Op.FREE and other.request.order == 0 and start + 3 <= other.accept_cycle < ticket.accept_cycle
                ]
        previous = ticket.accept_cycle
    return found


@tkv_test(not_run=lambda build: "frees on other streams need two streams or more" if build.num_streams < 2 else None)
async def test_refill_under_frees(dut):
    """Allocations at order 0 that need a refill from one free page per leaf
    word, while the other streams free order-0 blocks with live buddies in
    every cycle, so that every free probes the order-0 map. Once an allocation
    is held, no such free may be accepted until it is."""
    env = await Env.create(dut, seed=67, budget=600_000, name="refill under frees")
    build = env.build
    await drain_pool(env)

    # Order-0 blocks to free, in the highest unreserved 1024 pages
    span = 1024
    base = next(
        (b for b in range(build.num_pages - span, -1, -span) if not any(env.model.is_reserved(p) for p in range(b, b + span))),
        None,
    )
    if base is None:
        env.fail(f"no unreserved run of {span} pages")
    await make_region(env, base, span, 0)
    spare = [base + 2 * i + 1 for i in range(span // 2)]
    scattered = await leaf_word_pool(env, base, avoid=(base, base + span))
    if len(scattered) < 3 * BATCH_MAX:
        env.fail(f"only {len(scattered)} leaf words below page {base} could be given a free page")

    variants = (
        ("batch behind a batch", [Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0)]),
        ("alloc behind a batch", [Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), Request(Op.ALLOC, order=0, gap=0)]),
    )
    for name, requests in variants:
        # Frees on every other stream, back to back, until the allocations are in
        state = {"stop": False}

        def source(stream: int, state=state):
            if state["stop"] or not spare:
                env.drivers[stream].source = None
                return None
            return Request(Op.FREE, order=0, page=spare.pop(0), gap=0)

        for stream in range(1, env.streams):
            env.drivers[stream].source = source
        await env.cycles(8)
        tickets = [env.send(request, 0) for request in requests]
        while tickets[-1].accept_cycle is None:
            await env.cycles(1)
        state["stop"] = True
        await env.settle()

        held = tickets[-1]
        # Frees presented on the other streams while the allocation waited
        frees = [
            t
            for t in env.scoreboard.history
            if t.request.op == Op.FREE and t.stream != 0 and t.present_cycle < held.accept_cycle and t.accept_cycle >= held.present_cycle
        ]
        for ticket in tickets:
            env.expect(ticket, Status.OK)
        for ticket in frees:
            env.expect(ticket, Status.OK)
        bound = turn_hold_bound(env.streams, build.max_order, [leaf_word_refill(build.num_pages)], table=True)
        env.measure_turn_holds(tickets, bound, name)
        # Once held at order 0, no free that probes it may enter, apart from
        # those granted before the wait was known
        late = late_frees(env, tickets)
        if late:
            env.fail(f"{name}: {len(late)} order-0 frees were accepted while the allocation waited, first {late[0]}")
        dut._log.info(
            "%s: %s held %d cycles at the port while %d frees were presented, answered %d cycles after acceptance",
            name,
            held.request.describe(),
            held.port_hold,
            len(frees),
            held.latency,
        )
        if not spare:
            env.fail("the frees ran out before the allocation was accepted, so the hold under frees was not bounded by the test")
        if held.port_hold and len(frees) >= 3:
            tkv_cover.hit("review.T9")
        await env.check_free_counts()
    await env.restart()
    await env.finish()


def describe_run(tickets: list[Ticket]) -> str:
    parts = []
    for ticket in ordered(tickets):
        latency = ticket.latency if ticket.response_cycle is not None else None
        parts.append(
            f"{ticket.request.describe()} on stream {ticket.stream} accepted at {ticket.accept_cycle}, "
            f"expected {ticket.expected_status.name}, latency {latency}"
        )
    return "; ".join(parts)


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


LEAF_WORD = 64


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


# A free behind an allocation that waits for a refill


def repeat_after_free(env: Env, free: Request) -> bool:
    """Whether the interface gives a lone stream its repeat right after the
    FREE, on a quiet engine where every queue holds the lowest free blocks of
    its order. Every order needs 16 spare entries after the FREE's claim of
    one entry at each order from its own to MAX_ORDER-2, unless its queue
    holds every free block of the order."""
    top = env.build.max_order - 1
    for order in range(env.build.max_order):
        free_count = env.model.free_count(order)
        claim = 1 if free.order <= order < top else 0
        if free_count > QUEUE_DEPTH and QUEUE_DEPTH - claim < BATCH_MAX:
            return False
    return True


@tkv_test()
async def test_free_behind_refill_wait(dut):
    """Sixteen free order-0 blocks with live buddies, all queued, and up to
    three more above them. A FREE F0 below them pushes the last queued
    block out, an ALLOC or BATCH A follows on the same stream, and a FREE
    F1 presents three cycles after F0. In the merging variants F0 instead
    merges with the lowest queued block. A is taken on the repeat grant
    exactly where the interface gives one: with the queue holding every
    free block, and never with more blocks in the bitmap, where F0's claim
    leaves 15 spare entries. F1 must meet the free bound whatever A waits
    for, and all latencies are logged."""
    env = await Env.create(dut, seed=712, budget=300_000, name="free behind refill wait")
    build = env.build
    bound = free_bound(build.max_order)
    # With two response slots F0 and A fill the stream, so F1 comes from the next one
    behind = 0 if build.rsp_slots >= 3 or env.streams == 1 else 1

    await drain_pool(env)
    base = usable_region(env, 64)
    worst = (0, "")
    longest_wait = 0
    wrong: list[str] = []
    repeats: Counter[str] = Counter()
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

        release_request = Request(Op.FREE, order=0, page=release)
        expected = repeat_after_free(env, release_request)
        planned = env.cycle + 8
        first = await present_at(env, release_request, 0, planned)
        taken = env.send(Request(allocation.op, allocation.order, allocation.count, gap=0), 0)
        second = await present_at(env, Request(Op.FREE, order=0, page=page), behind, planned + 3)
        await env.settle()
        tickets = [first, taken, second]
        for ticket in tickets:
            env.expect(ticket, Status.OK)
        name = f"{extra} blocks above the queue, F0 {'merging' if merges else 'below the queue'}, {timeline(tickets)}"
        dut._log.info("F0 latency %d, A latency %d, F1 latency %d: %s", first.latency, taken.latency, second.latency, name)
        repeated = taken.accept_cycle == first.accept_cycle + 1
        repeats["repeat" if repeated else "no repeat"] += 1
        if repeated != expected:
            wrong.append(f"A was {'' if repeated else 'not '}taken on the repeat grant after F0, where the interface gives {'one' if expected else 'none'}: {name}")
            dut._log.error("%s", wrong[-1])
        env.measure("free latency", second.latency, bound, f"F1 behind A: {name}")
        if second.latency > worst[0]:
            worst = (second.latency, name)
        longest_wait = max(longest_wait, taken.latency)
    dut._log.info("repeat grants after F0: %s", dict(repeats))
    dut._log.info("longest F1 latency %d of %d, longest A latency %d: %s", worst[0], bound, longest_wait, worst[1])
    await env.free_all()
    await env.finish()
    if wrong:
        env.fail(f"{len(wrong)} of {len(variants) + len(merging)} variants broke the repeat rule, first: {wrong[0]}")
    if not repeats["repeat"] or not repeats["no repeat"]:
        env.fail(f"the variants gave {dict(repeats)}, so one side of the repeat rule was not exercised")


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


async def run_long_refill(env: Env, case: LongRefill, from_valid: bool = False) -> Optional[tuple[Ticket, Ticket]]:
    """Lay out the case, time the batch on the quiet layout, then run the
    requests of the case around it and check them. With from_valid the
    batch is also timed from its first valid cycle. Returns the batch and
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

    # The wait that the port hold moves out of the latency. The batch holds
    # the turn from its first valid cycle when every older allocation was
    # accepted before it presented.
    valid_bound = hold_bound + ALLOC_BOUND
    older = [t.accept_cycle for t in env.scoreboard.history if t.request.op in ALLOCATING and t.accept_cycle is not None and t.sequence < held.sequence]
    from_turn = not older or max(older) < held.present_cycle
    if from_valid and from_turn:
        env.measure(
            "batch valid to response" + (", level-1 words" if case.level1 else ""),
            held.from_valid,
            valid_bound,
            f"{summary}; presented at cycle {held.present_cycle}, accepted at {held.accept_cycle}, answered at {held.response_cycle}",
        )
    elif from_valid:
        dut._log.info("%s: the batch does not hold the turn from its first valid cycle, so it is not timed from there", name)

    dut._log.info("%s", summary)
    dut._log.info(
        "%s: the batch takes %d blocks from outside the queue, held %d cycles at the port against H %d, answered after "
        "%d cycles against %d (%d on the quiet layout), %d from valid against H + %d = %d; the free behind it %s, "
        "latencies %d and %d of %d",
        name,
        needed,
        held.port_hold,
        hold_bound,
        held.latency,
        ALLOC_BOUND,
        idle.latency,
        held.from_valid,
        ALLOC_BOUND,
        valid_bound,
        behind_what,
        second.latency,
        third.latency,
        bound,
    )
    await env.check_free_counts()
    return held, idle


async def long_refills(env: Env, cases: tuple[LongRefill, ...], from_valid: bool = False) -> None:
    """Every case that fits the build, then the longest waits of the batch."""
    hold: Optional[tuple[int, str]] = None
    delay: Optional[tuple[int, str]] = None
    latency: Optional[tuple[int, str]] = None
    valid: Optional[tuple[int, str]] = None
    for case in cases:
        result = await run_long_refill(env, case, from_valid)
        if result is None:
            continue
        held, idle = result
        if hold is None or held.port_hold > hold[0]:
            hold = (held.port_hold, case.name)
        if delay is None or held.latency - idle.latency > delay[0]:
            delay = (held.latency - idle.latency, case.name)
        if latency is None or held.latency > latency[0]:
            latency = (held.latency, case.name)
        if valid is None or held.from_valid > valid[0]:
            valid = (held.from_valid, case.name)
    if hold is None or delay is None or latency is None or valid is None:
        env.fail("no case fitted the pool, so no batch waited for a long refill")
    env.dut._log.info(
        "longest wait of the batch for its blocks: %d cycles at the port (%s), %d cycles over its latency on the quiet layout (%s)",
        hold[0],
        hold[1],
        delay[0],
        delay[1],
    )
    env.dut._log.info(
        "longest answer of the batch: %d cycles from acceptance (%s), %d cycles from its first valid cycle (%s)",
        latency[0],
        latency[1],
        valid[0],
        valid[1],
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
    The pushed blocks sit one per leaf word, or one per level-1 word. The
    batch is also timed from its first valid cycle, against H plus the
    allocation bound."""
    env = await Env.create(dut, seed=714, budget=400_000, name="free behind spilled refill")
    await long_refills(env, SPILLED_REFILLS, from_valid=True)


# A batch behind a FREE that fills a stocked queue and one that pushes out of it


async def idle_batch_latency(env: Env, base: int) -> int:
    """Latency of a BATCH of 16 at order 0 on a quiet engine whose order-0
    queue holds 16 free blocks, every one with a live buddy."""
    await drain_pool(env)
    await make_region(env, base, 64, 0)
    for index in range(QUEUE_DEPTH):
        env.send(Request(Op.FREE, order=0, page=base + 2 * index + 1), lane(env, index))
    await quiet_engine(env)
    ticket = await env.do(Request(Op.BATCH, order=0, count=BATCH_MAX))
    env.expect(ticket, Status.OK, [base + 2 * index + 1 for index in range(QUEUE_DEPTH)])
    return ticket.latency


@tkv_test()
async def test_batch_behind_queue_filling_free(dut):
    """Fifteen free order-0 blocks, all queued, so the order is stocked with
    one entry to spare. On one stream, FREE P1 inserts a block above them and
    fills the queue, FREE P2 inserts one below and pushes P1's block out,
    an ALLOC takes the lowest block, and a BATCH of 16 needs every free
    block that is left, the pushed one included. Gaps move the ALLOC and the
    batch against the FREEs' X3 cycles. The batch must not wait inside for
    the walker: it is checked against the allocation bound and, as the
    delay of an allocation by a free, against the same batch on a quiet
    engine."""
    env = await Env.create(dut, seed=715, budget=400_000, name="batch behind queue filling free")
    build = env.build
    bound = free_bound(build.max_order)
    base = usable_region(env, 64)
    idle = await idle_batch_latency(env, base)
    queued = [base + 1 + 4 * index for index in range(QUEUE_DEPTH - 1)]
    worst_delay = (-1, "")
    for before_alloc in range(3):
        for before_batch in range(3):
            await drain_pool(env)
            await make_region(env, base, 64, 0)
            for index, page in enumerate(queued):
                env.send(Request(Op.FREE, order=0, page=page), lane(env, index))
            await quiet_engine(env)
            if env.model.free_blocks(0) != queued or any(env.model.free_count(m) for m in range(1, build.max_order)):
                env.fail(f"the layout is not the 15 queued order-0 blocks alone: {[env.model.free_count(m) for m in range(build.max_order)]}")

            tickets = [
                env.send(Request(Op.FREE, order=0, page=base + 62, gap=0), 0),
                env.send(Request(Op.FREE, order=0, page=base + 2, gap=0), 0),
                env.send(Request(Op.ALLOC, order=0, gap=before_alloc), 0),
                env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=before_batch), 0),
            ]
            await env.settle()
            expected = sorted(queued + [base + 2, base + 62])
            for ticket, pages in zip(tickets, [None, None, expected[:1], expected[1:]]):
                env.expect(ticket, Status.OK, pages)
            name = f"gaps {before_alloc} and {before_batch}: {timeline(tickets)}"
            dut._log.info("%s", name)
            batch = tickets[-1]
            for ticket in tickets[:2]:
                env.measure("free latency", ticket.latency, bound, name)
            env.measure("alloc delay by free", batch.latency - idle, DELAY_BOUND, f"{name}; {idle} cycles on a quiet engine")
            if batch.latency - idle > worst_delay[0]:
                worst_delay = (batch.latency - idle, name)
    dut._log.info("longest delay of the batch %d cycles over %d on a quiet engine: %s", worst_delay[0], idle, worst_delay[1])
    await env.free_all()
    await env.finish()


# An allocation among frees that evict from a full queue


def _evicting_frees_not_run(build) -> Optional[str]:
    if build.num_streams < 3:
        return f"the frees come from other streams than the allocation's, two or more, and NUM_STREAMS is {build.num_streams}"
    return None


@tkv_test(not_run=_evicting_frees_not_run)
async def test_alloc_among_evicting_frees(dut):
    """The order-0 queue is full and more blocks sit in the bitmap. Every
    stream but stream 0 presents two FREEs of even pages below the queue in
    descending order, whose odd buddies are live, so every one inserts at
    the head of the full queue and evicts its last entry into the pending
    buffer of map 0, which turns busy. Stream 0 presents an ALLOC a few
    cycles into the flood, at order 0 or at order 1 with one free order-1
    block. Every FREE is checked against the free bound and the ALLOC
    against the allocation bound."""
    env = await Env.create(dut, seed=716, budget=600_000, name="alloc among evicting frees")
    build = env.build
    bound = free_bound(build.max_order)
    senders = list(range(1, env.streams))
    flood = [2 * (31 - index) for index in range(2 * len(senders))]
    base = usable_region(env, 128)
    high = [base + 65 + 2 * index for index in range(2 * QUEUE_DEPTH)]
    worst = (0, "")
    for order in (0, 1):
        for offset in range(9):
            await drain_pool(env)
            await make_region(env, base, 128, 0)
            for index, page in enumerate(high):
                env.send(Request(Op.FREE, order=0, page=page), lane(env, index))
            if order == 1:
                for page in (base, base + 1):
                    env.send(Request(Op.FREE, order=0, page=page), 0)
            await quiet_engine(env)

            planned = env.cycle + 4
            frees = []
            for index, page in enumerate(flood):
                stream = senders[index % len(senders)]
                if index < len(senders):
                    frees.append(await present_at(env, Request(Op.FREE, order=0, page=base + page), stream, planned))
                else:
                    frees.append(env.send(Request(Op.FREE, order=0, page=base + page, gap=0), stream))
            alloc = await present_at(env, Request(Op.ALLOC, order=order), 0, planned + offset)
            await env.settle()
            tickets = frees + [alloc]
            for ticket in tickets:
                env.expect(ticket, Status.OK)
            name = f"ALLOC of order {order} {offset} cycles into the flood: {timeline(tickets)}"
            for ticket in frees:
                env.measure("free latency", ticket.latency, bound, name)
                if ticket.latency > worst[0]:
                    worst = (ticket.latency, name)
            env.measure("alloc latency", alloc.latency, ALLOC_BOUND, name)
    dut._log.info("longest free latency %d of %d: %s", worst[0], bound, worst[1])
    await env.free_all()
    await env.finish()


# A FREE right behind an allocation that waits for FREEs held by a drain

# FREEs accepted back to back before the port holds order-0 FREEs on map 0's
# busy flag: seven that fire and evict before the map turns busy, and three
# more that wait in the issue unit for its drain
EVICTING_FREES = 7
DRAIN_WAITERS = 3


def _waiting_frees_not_run(build) -> Optional[str]:
    if build.num_streams < 8:
        return f"the FREEs come from seven streams beside the ALLOC's, and NUM_STREAMS is {build.num_streams}"
    return None


@tkv_test(not_run=_waiting_frees_not_run)
async def test_free_behind_alloc_among_evicting_frees(dut):
    """The layout of test_alloc_among_evicting_frees: a full order-0 queue
    with more blocks in the bitmap, and order-0 FREEs of even pages below it
    whose buddies are live, so that every one evicts into map 0's pending
    buffer. Streams 1 to 7 present one FREE each in one cycle, and streams 1
    to 3 a second one, so that ten are accepted back to back. The last three
    are accepted before the port sees map 0 busy and wait in the issue unit
    for its drain. Stream 0's ALLOC presents so that it is known when the
    port first holds those FREEs, and stream 1 then presents a FREE of order
    1, which touches no busy map and can be accepted in the cycle after the
    ALLOC. That FREE waits for the ALLOC, which waits for the FREEs ahead of
    it. Stream 4 presents one more order-0 FREE, which the port holds until
    the drain. The ALLOC is of order 0, or of order 1 with one free order-1
    block, whose plan is not proof against a merge. Every FREE is checked
    against the free bound and the ALLOC against the allocation bound, and
    the log gives the acceptance order and the FREE accepted after the
    ALLOC."""
    env = await Env.create(dut, seed=717, budget=300_000, name="free behind alloc among evicting frees")
    build = env.build
    bound = free_bound(build.max_order)
    flood = [2 * (31 - index) for index in range(EVICTING_FREES + DRAIN_WAITERS + 1)]
    base = usable_region(env, 256)
    high = [base + 65 + 2 * index for index in range(2 * QUEUE_DEPTH)]
    # The order-1 FREE's own block, with its buddy live
    single = base + 128
    worst = (0, "")
    for order in (0, 1):
        await drain_pool(env)
        await make_region(env, base, 128, 0)
        await make_region(env, single, 4, 1)
        for index, page in enumerate(high):
            env.send(Request(Op.FREE, order=0, page=page), lane(env, index))
        if order == 1:
            for page in (base, base + 1):
                env.send(Request(Op.FREE, order=0, page=page), 0)
        await quiet_engine(env)
        if env.model.free_blocks(0) != high or env.model.free_count(1) != order:
            env.fail(f"the layout is not the {len(high)} high order-0 blocks with {order} free order-1 block")

        # First FREEs in one cycle, then the second ones right behind them
        planned = env.cycle + 4
        frees = []
        for index, page in enumerate(flood[:EVICTING_FREES]):
            frees.append(await present_at(env, Request(Op.FREE, order=0, page=base + page), index + 1, planned))
        for index, page in enumerate(flood[EVICTING_FREES:-1]):
            frees.append(env.send(Request(Op.FREE, order=0, page=base + page, gap=0), index + 1))
        frees.append(env.send(Request(Op.FREE, order=0, page=base + flood[-1], gap=0), DRAIN_WAITERS + 1))
        frees.append(env.send(Request(Op.FREE, order=1, page=single, gap=0), 1))

        # The flood is accepted from planned + 2, so the ALLOC is known from
        # the grant that follows the tenth FREE's
        waiting = EVICTING_FREES + DRAIN_WAITERS
        alloc = await present_at(env, Request(Op.ALLOC, order=order), 0, planned + waiting)
        await env.settle()
        tickets = frees + [alloc]
        for ticket in tickets:
            env.expect(ticket, Status.OK)

        # Alignment at the ports
        accepted = ordered(tickets)
        cycles = [ticket.accept_cycle for ticket in accepted]
        position = accepted.index(alloc)
        after = accepted[position + 1] if position + 1 < len(accepted) else None
        aligned = (
            position == waiting
            and after is frees[-1]
            and cycles[: waiting + 2] == list(range(cycles[0], cycles[0] + waiting + 2))
        )
        name = f"ALLOC of order {order} among {len(flood)} order-0 FREEs: {timeline(tickets)}"
        if aligned:
            note = f"the ALLOC follows the {waiting} FREEs back to back and the order-1 FREE follows it"
        else:
            note = f"the ALLOC is accepted after {position} of the FREEs, not right after the {waiting} with the order-1 FREE behind it"
        if after is None:
            dut._log.info("%s; %s, and no FREE is accepted after it", name, note)
        else:
            dut._log.info("%s; %s, and the FREE after it takes %d cycles", name, note, after.latency)
            if after.latency > worst[0]:
                worst = (after.latency, name)
        for ticket in frees:
            env.measure("free latency", ticket.latency, bound, name)
        env.measure("alloc latency", alloc.latency, ALLOC_BOUND, name)
    dut._log.info("longest latency of a FREE accepted right after the ALLOC %d of %d: %s", worst[0], bound, worst[1])
    await env.free_all()
    await env.finish()
