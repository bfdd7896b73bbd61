"""Requests that meet on one block, buddy pair or order in the engine."""

from __future__ import annotations

import tkv_cover
from tkv_env import BATCH_MAX, Env, Request, Ticket, tkv_test
from tkv_helpers import (
    clone,
    first_of,
    free_state,
    lane,
    live_buddies,
    make_live,
    make_region,
    race,
    reset_pool,
    stagger,
    summary,
    timeline,
    usable_region,
)
from tkv_model import Op, Status
from tkv_targets import ALLOC_BOUND, DELAY_BOUND, fairness_bound, free_bound, leaf_word_refill, turn_hold_bound
from tkv_traffic import LeafWordBatches, StreamSource, carve, drain_pool, top_blocks

OFFSETS = (0, 1, -1, 2, -2)


def race_orders(env: Env) -> list[int]:
    top = env.build.max_order - 1
    return sorted({0, 1, top - 1})


@tkv_test()
async def test_free_meets_alloc_of_buddy(dut):
    """A free of X next to an allocation that takes the buddy of X."""
    env = await Env.create(dut, seed=31, budget=600_000, name="free meets alloc of buddy")
    await drain_pool(env)
    seen = {"free first": [], "alloc first": []}

    same_cycle = {"free first": 0, "alloc first": 0}

    for order in race_orders(env):
        # Both streams take each role, so a same-cycle pair meets the arbiter both ways
        for offset, stream in [(offset, 0) for offset in OFFSETS] + [(0, 1 % env.streams)]:
            block, buddy = await carve(env, order)
            free, alloc = await race(env, Request(Op.FREE, order=order, page=block), Request(Op.ALLOC, order=order), offset, stream)
            gap = abs(alloc.accept_cycle - free.accept_cycle)
            if offset == 0 and env.streams > 1:
                same_cycle["free first" if first_of(free, alloc) is free else "alloc first"] += 1
            env.expect(free, Status.OK)
            if first_of(free, alloc) is free:
                # The free merges with the buddy and the allocation splits the result
                env.expect(alloc, Status.OK, [block])
                seen["free first"].append(gap)
            else:
                env.expect(alloc, Status.OK, [buddy])
                if block not in env.model.free_blocks(order):
                    env.fail(f"free of {block} merged with its buddy {buddy}, which an older allocation took")
                seen["alloc first"].append(gap)
            await env.check_free_counts()
            await drain_pool(env)

    # The front end may hold a request back, so consecutive acceptance is
    # reported and not required. Both orders must occur.
    dut._log.info("acceptance gaps seen: %s", seen)
    # The arbiter may favour one kind, so a missing order is reported, not failed
    dut._log.info("pairs presented in the same cycle, by acceptance order: %s", same_cycle)
    for case, gaps in seen.items():
        if not gaps:
            env.fail(f"no attempt was accepted with the {case}")
    await env.restart()
    await env.finish()


@tkv_test()
async def test_free_then_alloc_needs_merge(dut):
    """The allocation can only be served by the block that the free merges."""
    env = await Env.create(dut, seed=32, budget=600_000, name="free then alloc needs merge")
    await drain_pool(env)
    build = env.build

    for order in race_orders(env):
        for offset in OFFSETS:
            # Only the buddy of block is free, at order k, and nothing larger
            block, buddy = await carve(env, order)
            await drain_pool(env)
            env.expect(await env.do(Request(Op.FREE, order=order, page=buddy)), Status.OK)
            free, alloc = await race(env, Request(Op.FREE, order=order, page=block), Request(Op.ALLOC, order=order + 1), offset)
            env.expect(free, Status.OK)
            if first_of(free, alloc) is free:
                env.expect(alloc, Status.OK, [block])
            else:
                env.expect(alloc, Status.NO_SPACE, [])
            await drain_pool(env)

        # Exhaustion at order k while a larger block is mid-coalesce
        block, buddy = await carve(env, order)
        env.expect(await env.do(Request(Op.ALLOC, order=order)), Status.OK, [buddy])
        await drain_pool(env)
        one = env.send(Request(Op.FREE, order=order, page=block, gap=0), 0)
        two = env.send(Request(Op.FREE, order=order, page=buddy, gap=0), 1 % env.streams)
        three = env.send(Request(Op.ALLOC, order=order, gap=1 if env.streams > 1 else 0), 2 % env.streams)
        await env.settle()
        env.expect(one, Status.OK)
        env.expect(two, Status.OK)
        if three.sequence > max(one.sequence, two.sequence):
            env.expect(three, Status.OK, [block])
        await env.check_free_counts()
        await drain_pool(env)

    await env.restart()
    await env.finish()


@tkv_test()
async def test_free_judged_before_younger_alloc(dut):
    """A free of a free block next to an allocation that takes that block."""
    env = await Env.create(dut, seed=33, budget=600_000, name="free judged before younger alloc")
    await drain_pool(env)
    top = env.build.max_order - 1

    for offset in OFFSETS:
        page = sorted(p for p, o in env.model.live.items() if o == top)[0]
        env.expect(await env.do(Request(Op.FREE, order=top, page=page)), Status.OK)
        free, alloc = await race(env, Request(Op.FREE, order=top, page=page), Request(Op.ALLOC, order=top), offset)
        env.expect(alloc, Status.OK, [page])
        if first_of(free, alloc) is free:
            env.expect(free, Status.NOT_ALLOCATED)
        else:
            env.expect(free, Status.OK)
        await drain_pool(env)
    await env.restart()
    await env.finish()


@tkv_test()
async def test_free_below_queue_head(dut):
    """A free below the lowest free block, then allocations."""
    env = await Env.create(dut, seed=34, budget=100_000, name="free below queue head")
    build = env.build

    tickets = [env.send(Request(Op.BATCH, order=0, count=BATCH_MAX), i % env.streams) for i in range(8)]
    await env.settle()
    pages = sorted(p for t in tickets for p in t.pages)
    for index in (2, 70, 5):
        # Below every free order-0 block, with a live buddy so that it stays at order 0
        free = env.model.free_blocks(0)
        candidates = [p for p in pages if env.model.live.get(p) == 0 and env.model.live.get(p ^ 1) == 0 and (not free or p < free[0])]
        if not candidates:
            env.fail("no allocated order-0 block lies below the free order-0 blocks")
        page = candidates[min(index, len(candidates) - 1)]
        env.expect(await env.do(Request(Op.FREE, order=0, page=page)), Status.OK)
        ticket = await env.do(Request(Op.ALLOC, order=0))
        env.expect(ticket, Status.OK, [page])
        tkv_cover.hit("review.R1")

    # Allocate a block, then free its buddy in the next cycle
    for order in range(build.max_order - 1):
        ticket = await env.do(Request(Op.BATCH, order=order, count=2))
        low, high = ticket.pages
        if high == low ^ (1 << order):
            env.expect(await env.do(Request(Op.FREE, order=order, page=low)), Status.OK)
            alloc = env.send(Request(Op.ALLOC, order=order, gap=0), 0)
            free = env.send(Request(Op.FREE, order=order, page=high, gap=1), 1 % env.streams)
            await env.settle()
            if alloc.sequence < free.sequence:
                env.expect(alloc, Status.OK, [low])
                env.expect(free, Status.OK)
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_frees_back_to_back_all_streams(dut):
    """Every stream frees without a gap, with the free latency measured."""
    env = await Env.create(dut, seed=35, budget=100_000, name="frees back to back")

    for order in (0, 3):
        tickets = [env.send(Request(Op.BATCH, order=order, count=BATCH_MAX), i % env.streams) for i in range(2 * env.streams)]
        await env.settle()
        blocks = [p for t in tickets for p in t.pages]
        env.set_gaps(0, 0)
        for index, page in enumerate(blocks):
            env.send(Request(Op.FREE, order=order, page=page), index % env.streams)
        await env.settle()
        if not env.model.is_initial():
            env.fail("frees did not restore the initial pool")
        await env.check_free_counts()

    # A batch, a free of an unrelated order-3 block and an order-1 allocation
    order3 = await env.do(Request(Op.ALLOC, order=3))
    batch = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
    free = env.send(Request(Op.FREE, order=3, page=order3.pages[0], gap=1), 1 % env.streams)
    alloc = env.send(Request(Op.ALLOC, order=1, gap=2), 2 % env.streams)
    await env.settle()
    dut._log.info(
        "batch, free, alloc latencies %d, %d, %d cycles (accepted at %d, %d, %d)",
        batch.latency,
        free.latency,
        alloc.latency,
        batch.accept_cycle,
        free.accept_cycle,
        alloc.accept_cycle,
    )
    await env.free_all()
    await env.finish()


def pair(env: Env, first: Request, second: Request, offset: int) -> tuple[Ticket, Ticket]:
    """Two requests on streams 0 and 1, the second presented offset cycles
    after the first. On one stream they go back to back."""
    if env.streams == 1:
        one = env.send(Request(first.op, first.order, first.count, first.page, gap=0), 0)
        two = env.send(Request(second.op, second.order, second.count, second.page, gap=0), 0)
        return one, two
    one = env.send(Request(first.op, first.order, first.count, first.page, gap=max(0, -offset)), 0)
    two = env.send(Request(second.op, second.order, second.count, second.page, gap=max(0, offset)), 1)
    return one, two


def ordered(*tickets: Ticket) -> list[Ticket]:
    return sorted(tickets, key=lambda t: t.sequence)


async def free_pages(env: Env, pages: list[int], order: int = 0) -> None:
    for index, page in enumerate(pages):
        env.send(Request(Op.FREE, order=order, page=page), lane(env, index))
    await env.settle()
    for page in pages:
        if page not in env.model.free_blocks(order):
            env.fail(f"order-{order} block {page} is not free at its own order after its free")


def tail_pair(env: Env) -> int:
    """Page of a pair well above the low region, 20000 on the full pool."""
    if env.build.num_pages == 1 << 20:
        return 20000
    top_size = 1 << (env.build.max_order - 1)
    chunk = max(64, top_size)
    for base in range(env.build.num_pages * 3 // 4, env.build.num_pages, chunk):
        if not any(env.model.is_reserved(p) for p in range(base, base + chunk)):
            return base + min(32, top_size // 2)
    env.fail("no unreserved pair in the upper quarter of the pool")
    return -1


@tkv_test()
async def test_queue_tail_pair_merge(dut):
    """The 16 lowest free order-0 blocks end at the upper half of a pair, a
    free below them pushes it out, and a free of its buddy follows."""
    env = await Env.create(dut, seed=61, budget=400_000, name="queue tail pair merge")
    await drain_pool(env)
    low = usable_region(env, 64)
    tail = tail_pair(env)
    odd = [low + i for i in range(1, 32, 2) if i != 11][:15]
    variants = (("free of 10 first, buddy next cycle", 1), ("same cycle", 0), ("buddy free first", -1))

    for name, offset in variants:
        await make_region(env, low, 32, 0)
        await make_region(env, tail & ~3, 4, 0)
        await free_pages(env, odd + [tail + 1])
        queue = env.model.free_blocks(0)[:BATCH_MAX]
        if len(queue) != BATCH_MAX or queue[-1] != tail + 1:
            env.fail(f"setup gave the lowest free order-0 blocks {queue}, the 16th must be {tail + 1}")

        one, two = pair(env, Request(Op.FREE, order=0, page=low + 10), Request(Op.FREE, order=0, page=tail), offset)
        await env.settle()
        env.expect(one, Status.OK)
        env.expect(two, Status.OK)
        if tail not in env.model.free_blocks(1) or tail + 1 in env.model.free_blocks(0):
            env.fail(f"the model did not merge {tail} and {tail + 1} into one order-1 block")
        dut._log.info("%s: frees accepted at %d and %d", name, one.accept_cycle, two.accept_cycle)
        if abs(one.accept_cycle - two.accept_cycle) <= 1:
            tkv_cover.hit("review.S1")
        await env.check_free_counts()

        # Every block handed out once, checked against the model
        env.expect(await env.do(Request(Op.ALLOC, order=1)), Status.OK, [tail])
        ticket = await env.do(Request(Op.BATCH, order=0, count=BATCH_MAX))
        env.expect(ticket, Status.OK, sorted(odd + [low + 10]))
        await drain_pool(env)
    await env.restart()
    await env.finish()


@tkv_test()
async def test_free_meets_bitmap_head(dut):
    """A free whose buddy is the next block after the queue, and a free just
    above the queue's last entry while the next block is higher."""
    env = await Env.create(dut, seed=62, budget=400_000, name="free meets bitmap head")
    await drain_pool(env)
    base = usable_region(env, 64)
    queue = [base + i for i in range(1, 32, 2)]

    for offset in (0, 1, 2):
        # The buddy of the freed block is the first block beyond the queue
        await make_region(env, base, 64, 0)
        await free_pages(env, queue + [base + 41])
        free = env.send(Request(Op.FREE, order=0, page=base + 40, gap=0), 0)
        batch = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=offset), lane(env, 1))
        alloc = env.send(Request(Op.ALLOC, order=0, gap=offset if env.streams > 2 else 0), lane(env, 2))
        await env.settle()
        env.expect(free, Status.OK)
        env.expect(batch, Status.OK)
        env.expect(alloc, Status.OK)
        # Once both halves are merged, the seventeenth block is the lower half
        last = ordered(batch, alloc)[-1]
        pages = [p for t in ordered(batch, alloc) for p in t.pages]
        expected = queue + [base + 40 if free.sequence < last.sequence else base + 41]
        if pages != expected:
            env.fail(f"allocations around the free of {base + 40} returned {pages}, expected {expected}")
        if abs(batch.accept_cycle - free.accept_cycle) <= 8:
            tkv_cover.hit("review.S2")
        await env.check_free_counts()
        await drain_pool(env)

        # A free just above the queue while the next bitmap block is higher
        await make_region(env, base, 64, 0)
        await free_pages(env, queue + [base + 61])
        free = env.send(Request(Op.FREE, order=0, page=base + 33, gap=0), 0)
        batch = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=offset), lane(env, 1))
        first = env.send(Request(Op.ALLOC, order=0, gap=offset if env.streams > 2 else 0), lane(env, 2))
        second = env.send(Request(Op.ALLOC, order=0, gap=1), lane(env, 2))
        await env.settle()
        env.expect(free, Status.OK)
        tickets = ordered(batch, first, second)
        if all(t.sequence > free.sequence for t in tickets):
            pages = [p for t in tickets for p in t.pages]
            if pages != queue + [base + 33, base + 61]:
                env.fail(f"allocations after the free returned {pages}, expected lowest first {queue + [base + 33, base + 61]}")
        await env.check_free_counts()
        await drain_pool(env)
    await env.restart()
    await env.finish()


async def delay_of_alloc(env: Env, page: int, order: int, offset: int) -> None:
    """Full pool with page live at the order and its buddy live. The latency
    of the allocation after a free of page, against the same allocation on
    an idle engine."""
    idle_free = await env.do(Request(Op.FREE, order=order, page=page))
    env.expect(idle_free, Status.OK)
    idle = await env.do(Request(Op.ALLOC, order=order), lane(env, 1))
    env.expect(idle, Status.OK, [page])

    free, alloc = pair(env, Request(Op.FREE, order=order, page=page), Request(Op.ALLOC, order=order), offset)
    await env.settle()
    env.expect(free, Status.OK)
    if alloc.sequence < free.sequence:
        env.expect(alloc, Status.NO_SPACE, [])
        env.dut._log.info("order %d page %d offset %d: allocation accepted ahead of the free", order, page, offset)
        env.expect(await env.do(Request(Op.ALLOC, order=order)), Status.OK, [page])
        return
    env.expect(alloc, Status.OK, [page])
    delay = alloc.latency - idle.latency
    detail = (
        f"order {order} page {page}, free and allocation presented {offset} cycles apart, accepted at "
        f"{free.accept_cycle} and {alloc.accept_cycle}, latency {alloc.latency} against {idle.latency} when idle"
    )
    env.dut._log.info("%s", detail)
    env.measure("alloc delay by free", delay, DELAY_BOUND, detail)
    if alloc.latency > ALLOC_BOUND:
        env.dut._log.error("allocation latency %d over %d: %s", alloc.latency, ALLOC_BOUND, detail)


@tkv_test()
async def test_full_pool_free_then_alloc(dut):
    """Everything allocated, a free of a block whose buddy is live, and an
    allocation of its order right behind it."""
    env = await Env.create(dut, seed=63, budget=400_000, name="full pool free then alloc")
    top = env.build.max_order - 1
    await drain_pool(env)
    base = usable_region(env, 1 << top)

    for order in sorted({0, 1, top - 1}):
        await make_region(env, base, 1 << top, order)
        size = 1 << order
        blocks = (1 << top) // size
        pages = sorted({base, base + size, base + size * min(blocks - 1, blocks // 2 + 1), base + size * (blocks - 1)})
        for page in pages:
            for offset in (1, 0, 2):
                await delay_of_alloc(env, page, order, offset)
        await env.check_free_counts()
    if "alloc delay by free" not in env.figures:
        env.fail("no allocation was accepted after its free, so the delay was never measured")
    await env.restart()
    await env.finish()


class SmallAllocsBesideBatch(StreamSource):
    """Single order-0 ALLOCs back to back on every stream but the last, each
    block freed by its stream once it comes back, beside batches of 16 on the
    last stream, which frees its blocks before it asks again. The small
    streams go on until the last batch of 16 is answered."""

    def __init__(self, env: Env, rounds: int):
        self.env = env
        self.rounds = rounds
        self.wide = env.streams - 1
        self.owed: list[list[int]] = [[] for _ in range(env.streams)]
        self.issued = 0
        self.last = None
        self.answered = True

    @property
    def finished(self) -> bool:
        return self.issued >= self.rounds and self.answered

    def on_response(self, ticket: Ticket) -> None:
        if ticket.request.op in (Op.ALLOC, Op.BATCH) and ticket.status == Status.OK:
            self.owed[ticket.stream].extend(ticket.pages)
        if ticket.request is self.last:
            self.answered = True

    def source(self, stream: int):
        if self.owed[stream]:
            return Request(Op.FREE, order=0, page=self.owed[stream].pop(), gap=0)
        if stream == self.wide:
            if self.issued < self.rounds and self.answered:
                self.issued += 1
                self.answered = False
                self.last = Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0)
                return self.last
            if self.issued < self.rounds:
                return None
        elif not self.finished:
            return Request(Op.ALLOC, order=0, gap=0)
        self.env.drivers[stream].source = None
        return None


async def return_owed(env: Env, owed: list[list[int]]) -> None:
    """Frees of blocks returned after the source stopped."""
    while any(owed):
        for stream in range(env.streams):
            while owed[stream]:
                env.send(Request(Op.FREE, order=0, page=owed[stream].pop()), stream)
        await env.settle()


@tkv_test()
async def test_batch_not_starved(dut):
    """The last stream asks for a batch of 16 while the others keep taking
    batches of 8 from a pool with one free page per 64-page word, and then
    while they keep taking single blocks and freeing them."""
    env = await Env.create(dut, seed=64, budget=600_000, name="batch not starved")
    build = env.build
    if env.streams < 2:
        dut._log.info("one stream has nobody to be starved by, so only the fairness figure of the run is checked")
    await drain_pool(env)
    span = None
    for size in (4096, 2048, 1024, 512):
        try_base = next((b for b in range(0, build.num_pages - size + 1, size) if not any(env.model.is_reserved(p) for p in range(b, b + size))), None)
        if try_base is not None:
            span, base = size, try_base
            break
    if span is None:
        env.fail("no unreserved run of 512 pages")
    words = span // 64
    await make_region(env, base, span, 0)
    await free_pages(env, [base + 64 * w + 1 for w in range(words)])

    batches = LeafWordBatches(env, rounds=40)
    wide = batches.wide
    start = len(env.scoreboard.history)
    batches.start()
    await env.settle()
    bound = turn_hold_bound(env.streams, build.max_order, [leaf_word_refill(build.num_pages)], table=True)
    env.measure_turn_holds(env.scoreboard.history[start:], bound, "batches of 8 and 16 over one free page per leaf word")
    await return_owed(env, batches.owed)
    batches.stop()

    wide_batches = [t for t in env.scoreboard.history if t.stream == wide and t.request.op == Op.BATCH and t.request.count == BATCH_MAX]
    granted = sum(t.status == Status.OK for t in wide_batches)
    dut._log.info("stream %d: %d batches of 16 accepted, %d of them OK", wide, len(wide_batches), granted)
    if env.streams > 1 and not granted:
        env.fail(f"stream {wide} never got a batch of 16")
    if env.streams > 1:
        tkv_cover.hit("review.S4")
    await env.check_free_counts()

    # Single blocks and their frees on the other streams, which keep taking
    # queue entries away from the batch of 16
    if env.streams > 1:
        if env.model.free_blocks(0) != [base + 64 * w + 1 for w in range(words)]:
            env.fail("the batches did not give back every page of the leaf-word layout")
        small = SmallAllocsBesideBatch(env, rounds=8)
        start = len(env.scoreboard.history)
        small.start()
        await env.settle()
        phase = env.scoreboard.history[start:]
        env.measure_turn_holds(phase, bound, "batches of 16 beside single allocations and frees over one free page per leaf word")
        await return_owed(env, small.owed)
        small.stop()

        # Responses are taken at once, so every allocation of another stream
        # accepted after the first cycle of a batch counts against it
        wide_batches = [t for t in phase if t.stream == small.wide and t.request.op == Op.BATCH]
        if len(wide_batches) != small.rounds:
            env.fail(f"{len(wide_batches)} batches of 16 accepted, {small.rounds} presented")
        passed = []
        for ticket in wide_batches:
            if ticket.own_held:
                env.fail(f"stream {ticket.stream} held its own response back for {ticket.own_held} cycles, which the count of allocations that passed it does not leave out")
            others = [
                t for t in phase if t.stream != ticket.stream and t.request.op in (Op.ALLOC, Op.BATCH) and ticket.present_cycle < t.accept_cycle < ticket.accept_cycle
            ]
            passed.append(len(others))
            detail = (
                f"batch of 16 on stream {ticket.stream} presented at cycle {ticket.present_cycle} and accepted at cycle "
                f"{ticket.accept_cycle}, passed by {len(others)} single allocations"
            )
            env.measure("fairness", len(others), fairness_bound(env.streams), detail)
        frees = sum(1 for t in phase if t.request.op == Op.FREE and t.stream != small.wide)
        allocs = sum(1 for t in phase if t.request.op == Op.ALLOC)
        dut._log.info(
            "batches of 16 beside %d single allocations and %d frees: %s OK, port hold %s, valid to response %s, passed by %s",
            allocs,
            frees,
            sum(t.status == Status.OK for t in wide_batches),
            [t.port_hold for t in wide_batches],
            [t.from_valid for t in wide_batches],
            passed,
        )
        if not any(t.status == Status.OK for t in wide_batches):
            env.fail("no batch of 16 beside the single allocations was answered OK")
        if not any(passed) and max(t.port_hold for t in wide_batches) <= turn_hold_bound(env.streams, build.max_order, [], table=False):
            env.fail("the single allocations never held a batch of 16 back, so the case was not reached")
        await env.check_free_counts()
    await env.restart()
    await env.finish()


@tkv_test()
async def test_free_wrong_order_pair(dut):
    """A live order-2 block at page 64, freed at order 0 and at order 2 one
    cycle apart, and the mirror case with a younger allocation."""
    env = await Env.create(dut, seed=66, budget=400_000, name="free wrong order pair")
    # Page 64 where it is free to use, else page 64 of the first unreserved 128 pages
    page = usable_region(env, 128) + 64
    await drain_pool(env)

    for offset in (1, 0, -1):
        # Order 0 first, then the right order
        await make_live(env, page, 2)
        wrong, right = pair(env, Request(Op.FREE, order=0, page=page), Request(Op.FREE, order=2, page=page), offset)
        await env.settle()
        first, second = ordered(wrong, right)
        if first is wrong:
            env.expect(wrong, Status.WRONG_ORDER)
            env.expect(right, Status.OK)
        else:
            env.expect(right, Status.OK)
            env.expect(wrong, Status.NOT_ALLOCATED)
        await env.check_free_counts()
        await drain_pool(env)

        # The right order, then an allocation that takes page 64 at order 0,
        # then frees of page 64 at both orders
        await make_live(env, page, 2)
        right = env.send(Request(Op.FREE, order=2, page=page, gap=0), 0)
        alloc = env.send(Request(Op.ALLOC, order=0, gap=max(0, offset)), lane(env, 1))
        late_wrong = env.send(Request(Op.FREE, order=2, page=page, gap=max(0, offset) + 1), lane(env, 2))
        await env.settle()
        # Whichever free of order 2 goes first is valid
        first_free, second_free = ordered(right, late_wrong)
        env.expect(first_free, Status.OK)
        if alloc.sequence > first_free.sequence:
            env.expect(alloc, Status.OK, [page])
            env.expect(second_free, Status.WRONG_ORDER if second_free.sequence > alloc.sequence else Status.NOT_ALLOCATED)
        else:
            env.expect(alloc, Status.NO_SPACE, [])
        late = await env.do(Request(Op.FREE, order=0, page=page), lane(env, 1))
        if alloc.status == Status.OK:
            env.expect(late, Status.OK)
        await env.check_free_counts()
        await env.free_all()
        await drain_pool(env)
    await env.restart()
    await env.finish()


@tkv_test()
async def test_exhaustion_during_coalesce(dut):
    """Allocations at an exhausted order right behind the two frees that refill it."""
    env = await Env.create(dut, seed=53, budget=600_000, name="exhaustion during coalesce")
    top = env.build.max_order - 1
    orders = sorted({0, 1, top // 2, top - 1})
    gaps = (0, 1, 2)
    distances = []
    early = 0

    for order in orders:
        for variant in ("one order up", "to the top"):
            if variant == "to the top" and order + 1 == top:
                continue
            for gap in gaps:
                await reset_pool(env)
                low, high = await live_buddies(env, order)
                target = order + 1
                if variant == "to the top":
                    # Every split remainder of the top block is free, so the merge runs to the top
                    target = top
                    tails = [low + (1 << level) for level in range(order + 1, top)]
                    for index, (level, page) in enumerate(zip(range(order + 1, top), tails)):
                        if env.model.live.get(page) != level:
                            env.fail(f"the split remainder at page {page} is not live at order {level}")
                        env.send(Request(Op.FREE, order=level, page=page), lane(env, index))
                    await env.settle()
                    for level, page in zip(range(order + 1, top), tails):
                        if env.model.free_blocks(level) != [page]:
                            env.fail(f"the split remainder at page {page} is not the only free order-{level} block")
                if env.model.capacity(target):
                    env.fail(f"order {target} is not exhausted before the frees")

                one = env.send(Request(Op.FREE, order=order, page=low, gap=0), lane(env, 0))
                two = env.send(Request(Op.FREE, order=order, page=high, gap=0), lane(env, 1))
                alloc = env.send(Request(Op.ALLOC, order=target, gap=stagger(env, 1) + gap), lane(env, 2))
                again = env.send(Request(Op.ALLOC, order=target, gap=stagger(env, 1) + gap), lane(env, 3))
                await env.settle()
                dut._log.info("order %d %s, gap %d: %s", order, variant, gap, timeline([one, two, alloc, again]))

                env.expect(one, Status.OK)
                env.expect(two, Status.OK)
                merged = max(one.sequence, two.sequence)
                first, second = sorted([alloc, again], key=lambda t: t.sequence)
                if first.sequence > merged:
                    # The merged block exists, so the allocation must find it
                    env.expect(first, Status.OK, [low])
                    env.expect(second, Status.NO_SPACE, [])
                    distances.append(first.accept_cycle - max(one.accept_cycle, two.accept_cycle))
                else:
                    early += 1
                    env.expect(first, Status.NO_SPACE, [])
                    if second.sequence > merged:
                        env.expect(second, Status.OK, [low])
                await env.check_free_counts()

    dut._log.info(
        "allocations after the second free: %d, accepted %s cycles after it; before it: %d",
        len(distances),
        sorted(set(distances)),
        early,
    )
    if not distances:
        env.fail("no allocation was accepted after both frees")
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_frees_behind_batch(dut):
    """Every stream frees back to back right behind a batch."""
    env = await Env.create(dut, seed=56, budget=300_000, name="frees behind a batch")
    top = env.build.max_order - 1
    behind = {"older blocks": [], "the batch's own blocks": []}

    for order in sorted({0, min(3, top)}):
        owned = []
        for stream in range(env.streams):
            owned.append(env.send(Request(Op.BATCH, order=order, count=4), stream))
        await env.settle()
        pages = [p for t in owned for p in t.pages]

        for case in behind:
            snapshot = free_state(env.model)
            if case == "older blocks":
                targets = pages
            else:
                targets = clone(env).apply(Op.BATCH, order, BATCH_MAX, 0)[1]
            batch = env.send(Request(Op.BATCH, order=order, count=BATCH_MAX, gap=0), 0)
            frees = []
            for index, page in enumerate(targets):
                stream = lane(env, index)
                first_on_stream = index < env.streams and stream != 0
                gap = 1 if first_on_stream else 0
                frees.append(env.send(Request(Op.FREE, order=order, page=page, gap=gap), stream))
            await env.settle()

            env.expect(batch, Status.OK)
            after = [t for t in frees if t.sequence > batch.sequence]
            if not after:
                env.fail(f"no free of {case} was accepted after the batch")
            for ticket in after:
                env.expect(ticket, Status.OK)
            latencies = [t.latency for t in after]
            behind[case].extend(latencies)
            spread = max(t.accept_cycle for t in frees) - batch.accept_cycle
            dut._log.info(
                "order %d, frees of %s: batch latency %d, %d of %d frees accepted within %d cycles after it, "
                "free latency %s, target %d",
                order,
                case,
                batch.latency,
                len(after),
                len(frees),
                spread,
                summary(latencies),
                free_bound(env.build.max_order),
            )
            if case == "the batch's own blocks" and len(after) == len(frees):
                if free_state(env.model) != snapshot:
                    env.fail("freeing every block of the batch did not restore the free blocks seen before it")
            await env.check_free_counts()
        await env.free_all()

    for case, latencies in behind.items():
        dut._log.info("free latency behind a batch, %s: %s, target %d", case, summary(latencies), free_bound(env.build.max_order))
    await env.finish()


# Cycles by which the lower batch is presented after the higher one, and
# whether the two swap streams. Presented together, the round robin decides
# which goes first, so both stream assignments are tried.
BATCH_PLACES = ((0, False), (0, True), (1, False), (2, True))


async def lay_out(env: Env, low: int, low_blocks: int, high: int, high_blocks: int) -> None:
    """On a drained pool, exactly the given numbers of free blocks at the two
    orders, each with a live buddy, and nothing else free."""
    build = env.build
    low_span = 2 * low_blocks << low
    high_span = 2 * high_blocks << high
    size = 1 << (max(low_span, high_span) - 1).bit_length()
    base = usable_region(env, 2 * size)
    await make_region(env, base, low_span, low)
    await make_region(env, base + size, high_span, high)
    pages = [(base + (2 * i << low), low) for i in range(low_blocks)]
    pages += [(base + size + (2 * i << high), high) for i in range(high_blocks)]
    for index, (page, order) in enumerate(pages):
        env.send(Request(Op.FREE, order=order, page=page), lane(env, index))
    await env.settle()
    counts = [env.model.free_count(m) for m in range(build.max_order)]
    expected = [0] * build.max_order
    expected[low] += low_blocks
    expected[high] += high_blocks
    if counts != expected:
        env.fail(f"the layout left free counts {counts}, expected {expected}")


def batch_behind_batch(env: Env, high: Request, low: Request, offset: int, swap: bool) -> tuple[Ticket, Ticket]:
    """The higher batch and the lower one offset cycles later on streams 0
    and 1, or on 1 and 0 when swapped, or back to back on one stream."""
    if env.streams == 1:
        high.gap = low.gap = 0
        return env.send(high, 0), env.send(low, 0)
    high.gap = max(0, -offset)
    low.gap = max(0, offset)
    return env.send(high, int(swap)), env.send(low, int(not swap))


@tkv_test()
async def test_batch_refused_behind_higher_batch(dut):
    """A batch that takes the last blocks of a higher order, and in the next
    cycle a lower batch that only those blocks could have served. One layout
    leaves exactly enough for the lower batch, which must then be served."""
    env = await Env.create(dut, seed=101, budget=400_000, name="batch refused behind higher batch")
    top = env.build.max_order - 1
    high_order = min(3, top)
    # Free blocks at the lower and the higher order, the higher batch's count
    # and the lower one's. The last layout leaves exactly enough behind.
    layouts = (
        (0, 8, high_order, 4, 4, 16),
        (1, 1, 2, 2, 2, 4),
        (0, 0, top, 1, 1, 2),
        (0, 8, high_order, 4, 3, 16),
    )
    behind = {}

    for low, low_blocks, high, high_blocks, taken, wanted in layouts:
        name = f"batch of {taken} at order {high}, then of {wanted} at order {low}"
        await drain_pool(env)
        if low_blocks:
            await lay_out(env, low, low_blocks, high, high_blocks)
        else:
            tops = top_blocks(env)[:high_blocks]
            for index, page in enumerate(tops):
                env.send(Request(Op.FREE, order=high, page=page), lane(env, index))
            await env.settle()
        capacity = env.model.capacity(low)
        left = capacity - (taken << (high - low))
        refused = left < wanted
        if capacity < wanted or not 0 <= left <= BATCH_MAX:
            env.fail(f"layout at orders {low} and {high} gives capacity {capacity} for a batch of {wanted}")
        if refused:
            behind[name] = 0
        # Quiet cycles so that the walkers have queued every free block
        await env.check_free_counts()
        await env.cycles(64)

        for offset, swap in BATCH_PLACES:
            hits = tkv_cover.COVERAGE.hits["review.T10"]
            first, second = batch_behind_batch(
                env, Request(Op.BATCH, order=high, count=taken), Request(Op.BATCH, order=low, count=wanted), offset, swap
            )
            await env.settle()
            detail = timeline([first, second])
            dut._log.info("offset %d%s: %s", offset, ", streams swapped" if swap else "", detail)
            if second.sequence > first.sequence:
                env.expect(first, Status.OK)
                env.expect(second, Status.NO_SPACE if refused else Status.OK)
                if refused and second.accept_cycle == first.accept_cycle + 1:
                    behind[name] += 1
                    if tkv_cover.COVERAGE.hits["review.T10"] == hits:
                        env.fail(f"the refused batch right behind the higher batch was not counted: {detail}")

            # Nothing of the refused batch is left behind
            tickets = [first, second]
            if second.sequence > first.sequence and refused and left:
                rest = await env.do(Request(Op.BATCH, order=low, count=left), 1 % env.streams)
                over = await env.do(Request(Op.ALLOC, order=low), 0)
                env.expect(rest, Status.OK)
                env.expect(over, Status.NO_SPACE, [])
                tickets += [rest, over]
            await env.check_free_counts()

            # Everything back, for the next offset
            given = [(p, t.request.order) for t in tickets if t.status == Status.OK for p in t.pages]
            for index, (page, order) in enumerate(given):
                env.send(Request(Op.FREE, order=order, page=page), lane(env, index))
            await env.settle()
            counts = [env.model.free_count(m) for m in range(env.build.max_order)]
            if env.model.capacity(low) != capacity:
                env.fail(f"the blocks taken at offset {offset} did not come back: free counts {counts}")
            await env.cycles(64)

    dut._log.info("refused batches accepted in the cycle right after the higher batch: %s", behind)
    missed = [name for name, count in behind.items() if not count]
    if missed:
        env.fail(f"no lower batch was accepted in the cycle after the higher batch, so the case was never made: {', '.join(missed)}")
    await env.restart()
    await env.finish()
