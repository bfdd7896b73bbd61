"""Directed hazard cases between frees and allocations that meet in the engine."""

from __future__ import annotations

import random

import tkv_cover
from tkv_env import BATCH_MAX, Env, Request, Ticket, tkv_test
from tkv_helpers import lane, make_live, make_region, usable_region
from tkv_model import Op, Status
from tkv_targets import ALLOC_BOUND, DELAY_BOUND, fairness_bound, leaf_word_refill, turn_hold_bound
from tkv_traffic import LeafWordBatches, StreamSource, drain_pool, leaf_word_pool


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
async def test_chained_frees(dut):
    """Frees from every stream back to back over one 256-page region, so
    merges chain through each other."""
    env = await Env.create(dut, seed=65, budget=600_000, name="chained frees")
    build = env.build
    top = build.max_order - 1
    rng = random.Random(651)
    await drain_pool(env)
    span = max(256, 1 << top)
    base = usable_region(env, span)

    for round_index in range(6 if build.num_pages <= 1 << 14 else 2):
        # Mixed orders over the region
        order = 0 if round_index % 3 == 0 else None
        await make_region(env, base, span, top)
        shape = []
        page = base
        while page < base + span:
            level = order if order is not None else rng.randrange(min(4, top + 1))
            level = min(level, (page & -page).bit_length() - 1 if page else top)
            shape.append((page, level))
            page += 1 << level
        for page, level in shape:
            await make_live(env, page, level)
        rng.shuffle(shape)
        env.set_gaps(0, 0)
        frees = [env.send(Request(Op.FREE, order=level, page=page), lane(env, index)) for index, (page, level) in enumerate(shape)]
        await env.settle()
        for top_page in range(base, base + span, 1 << top):
            if top_page not in env.model.free_blocks(top):
                env.fail(f"the region did not merge back to the top-order block at {top_page}")
        cycles = sorted(t.accept_cycle for t in frees)
        if env.streams > 1 and len(frees) >= 16 and cycles[-1] - cycles[0] < 2 * len(frees):
            tkv_cover.hit("review.S5")
        await env.check_free_counts()
        await drain_pool(env)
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
