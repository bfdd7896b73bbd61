"""Allocation, splitting and batches at the top level."""

from __future__ import annotations

import tkv_cover
from tkv_env import BATCH_MAX, Env, Request, tkv_test
from tkv_helpers import (
    clone,
    free_state,
    free_with_live_buddy,
    lane,
    live_buddies,
    reset_pool,
    stagger,
    take_blocks,
    timeline,
)
from tkv_model import BuddyModel, Op, Status
from tkv_targets import ALLOC_BOUND, MARK_DRAIN, leaf_word_refill, level1_word_refill, turn_hold_bound
from tkv_traffic import carve, drain_pool, every_leaf_word_pool, top_blocks

# Pages given one free page per leaf word, which on the full pool would take
# far too long to set up
LEAF_WORD_POOL_LIMIT = 1 << 14


@tkv_test()
async def test_alloc_every_order(dut):
    env = await Env.create(dut, seed=12, budget=40_000, name="alloc every order")
    build = env.build

    # One at a time, freed straight away
    for order in range(build.max_order):
        ticket = await env.do(Request(Op.ALLOC, order=order))
        env.expect(ticket, Status.OK)
        ticket = await env.do(Request(Op.FREE, order=order, page=ticket.pages[0]))
        env.expect(ticket, Status.OK)
        if not env.model.is_initial():
            env.fail(f"the pool did not merge back after an order-{order} allocation was freed")
    await env.check_free_counts()

    # Several of every order, spread over the streams
    for round_index in range(3):
        for order in range(build.max_order):
            env.send(Request(Op.ALLOC, order=order), (order + round_index) % env.streams)
    await env.check_free_counts()
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_split_example(dut):
    """An order-0 allocation from a lone order-3 block."""
    env = await Env.create(dut, seed=13, budget=80_000, name="split example")

    # Two order-3 blocks from one split, then everything else
    first = await env.do(Request(Op.ALLOC, order=3))
    second = await env.do(Request(Op.ALLOC, order=3))
    base = second.pages[0]
    if env.build.name == "default":
        env.expect(first, Status.OK, [0])
        env.expect(second, Status.OK, [8])
    await drain_pool(env)
    ticket = await env.do(Request(Op.FREE, order=3, page=base))
    env.expect(ticket, Status.OK)
    if env.model.free_blocks(3) != [base] or any(env.model.free_count(m) for m in range(env.build.max_order) if m != 3):
        env.fail(f"setup did not leave only the order-3 block at page {base} free")

    ticket = await env.do(Request(Op.ALLOC, order=0))
    env.expect(ticket, Status.OK, [base])
    remainder = [env.model.free_blocks(m) for m in range(3)]
    if remainder != [[base + 1], [base + 2], [base + 4]]:
        env.fail(f"split left {remainder}, expected pages {base + 1}, {base + 2} and {base + 4} at orders 0, 1 and 2")
    await env.check_free_counts()
    await env.restart()
    await env.finish()


@tkv_test()
async def test_batch_full(dut):
    env = await Env.create(dut, seed=14, budget=40_000, name="batch full")
    build = env.build

    # A small pool has fewer than 16 blocks of the top orders, and there the
    # full batch must come back NO_SPACE
    for order in range(build.max_order):
        fits = env.model.capacity(order) >= BATCH_MAX
        ticket = await env.do(Request(Op.BATCH, order=order, count=BATCH_MAX))
        env.expect(ticket, Status.OK if fits else Status.NO_SPACE)
        await env.check_free_counts()
        await env.free_all()

    # One order-0 allocation leaves one free block at every order below the
    # top, so a full batch then draws on several orders
    await env.do(Request(Op.ALLOC, order=0))
    ticket = await env.do(Request(Op.BATCH, order=0, count=BATCH_MAX))
    env.expect(ticket, Status.OK)
    await env.check_free_counts()

    # Batches of every size
    for count in range(1, BATCH_MAX + 1):
        env.send(Request(Op.BATCH, order=count % build.max_order, count=count), count % env.streams)
    await env.check_free_counts()
    await env.free_all()
    await env.finish()


async def free_alternate(env: Env, pages: list[int], order: int, wanted: int) -> None:
    """Free wanted blocks of one order whose buddies stay live, so nothing merges."""
    chosen = []
    for page in pages:
        buddy = page ^ (1 << order)
        if len(chosen) < wanted and page & (1 << order) == 0 and env.model.live.get(buddy) == order:
            chosen.append(page)
    if len(chosen) < wanted:
        env.fail(f"only {len(chosen)} order-{order} blocks with a live buddy, {wanted} wanted")
    for index, page in enumerate(chosen):
        env.send(Request(Op.FREE, order=order, page=page), index % env.streams)
    await env.settle()


@tkv_test()
async def test_batch_capacity(dut):
    """Batches exactly at capacity and one block above it."""
    env = await Env.create(dut, seed=15, budget=200_000, name="batch capacity")
    build = env.build

    for order in (0, 1):
        # Blocks of three orders from one corner of the pool
        groups = {}
        for level, pairs in ((order, 3), (order + 1, 2), (order + 2, 2)):
            ticket = await env.do(Request(Op.BATCH, order=level, count=BATCH_MAX))
            env.expect(ticket, Status.OK)
            groups[level] = (ticket.pages, pairs)
        await drain_pool(env)

        # Capacity of 15 at the batch order, spread over three orders
        for level, (pages, pairs) in groups.items():
            await free_alternate(env, pages, level, pairs)
        capacity = sum(env.model.free_count(level) << (level - order) for level in range(order, build.max_order))
        if capacity != BATCH_MAX - 1:
            env.fail(f"setup gave a capacity of {capacity} order-{order} blocks, expected {BATCH_MAX - 1}")
        await env.check_free_counts()

        ticket = await env.do(Request(Op.BATCH, order=order, count=BATCH_MAX))
        env.expect(ticket, Status.NO_SPACE, [])
        await env.check_free_counts()

        ticket = await env.do(Request(Op.BATCH, order=order, count=BATCH_MAX - 1))
        env.expect(ticket, Status.OK)
        for request in (Request(Op.BATCH, order=order, count=1), Request(Op.ALLOC, order=order)):
            ticket = await env.do(request)
            env.expect(ticket, Status.NO_SPACE, [])

        # Later responses still follow the model
        for index in range(2 * env.streams):
            env.send(Request(Op.ALLOC, order=index % build.max_order), index % env.streams)
        await env.settle()
        await env.restart()

    # Whole pool at the top order, then one block too many
    top = build.max_order - 1
    await drain_pool(env)
    blocks = top_blocks(env)
    for index, page in enumerate(blocks[:4]):
        env.send(Request(Op.FREE, order=top, page=page), index % env.streams)
    await env.settle()
    ticket = await env.do(Request(Op.BATCH, order=top, count=len(blocks[:4]) + 1))
    env.expect(ticket, Status.NO_SPACE, [])
    ticket = await env.do(Request(Op.BATCH, order=top, count=len(blocks[:4])))
    env.expect(ticket, Status.OK)
    await env.restart()
    await env.finish()


@tkv_test()
async def test_bad_request(dut):
    env = await Env.create(dut, seed=16, budget=40_000, name="bad request")
    build = env.build
    page_probe = build.num_pages // 2

    requests = []
    for order in range(16):
        requests.append(Request(3, order=order, count=order, page=page_probe))
    for order in range(build.max_order, 16):
        requests.append(Request(Op.ALLOC, order=order))
        requests.append(Request(Op.BATCH, order=order, count=1))
        requests.append(Request(Op.FREE, order=order, page=0))
        # BAD_REQUEST comes before BAD_RANGE
        requests.append(Request(Op.FREE, order=order, page=build.num_pages))
    for count in [0] + list(range(BATCH_MAX + 1, 32)):
        requests.append(Request(Op.BATCH, order=0, count=count))

    tickets = [env.send(request, index % env.streams) for index, request in enumerate(requests)]
    await env.settle()
    for ticket in tickets:
        env.expect(ticket, Status.BAD_REQUEST, [])
    if not env.model.is_initial():
        env.fail("a rejected request changed the pool")
    await env.check_free_counts()
    await env.finish()


async def quiet(env: Env) -> None:
    """Let the engine go idle after the set-up, so that the next allocation
    waits for nothing. The longest internal work is the mark buffer's drain."""
    await env.settle()
    await env.cycles(2 * MARK_DRAIN)


def turn_bounds(env: Env, refill: int) -> tuple[int, int]:
    """H of a request that waits for nothing, and of one that waits for a
    refill of order 0 and for the order table."""
    build = env.build
    unheld = turn_hold_bound(env.streams, build.max_order, [], table=False)
    return unheld, turn_hold_bound(env.streams, build.max_order, [refill], table=True)


async def scattered_batches(env: Env, pages: list[int], refill: int, layout: str, state: str = "") -> None:
    """Two full batches back to back over order-0 blocks spread one per word.
    The older one finds its blocks in the queue, and the younger one holds the
    turn while the walker refills the queue."""
    for index, page in enumerate(pages):
        env.send(Request(Op.FREE, order=0, page=page), index % env.streams)
    await quiet(env)
    if env.model.free_blocks(0) != sorted(pages):
        env.fail("the scattered order-0 blocks are not the only free blocks")
    first = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
    second = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 1 % env.streams)
    await env.settle()
    older, younger = sorted([first, second], key=lambda t: t.sequence)
    env.expect(older, Status.OK, sorted(pages)[:BATCH_MAX])
    env.expect(younger, Status.OK, sorted(pages)[BATCH_MAX : 2 * BATCH_MAX])
    unheld, held = turn_bounds(env, refill)
    env.measure_turn_holds([older], unheld, f"{layout}, batch on a quiet engine", state="quiet engine")
    env.measure_turn_holds([younger], held, f"{layout}, batch behind a batch", state)
    env.dut._log.info(
        "scattered batches from page %d: latencies %d and %d cycles, accepted %d cycles apart, valid to response %d and %d, H %d and %d",
        min(pages),
        older.latency,
        younger.latency,
        younger.accept_cycle - older.accept_cycle,
        older.from_valid,
        younger.from_valid,
        unheld,
        held,
    )


@tkv_test()
async def test_batch_scattered(dut):
    """Batches whose blocks sit one per leaf word, and one per level-1 word."""
    env = await Env.create(dut, seed=17, budget=400_000, name="batch scattered")
    build = env.build
    word = 64
    wanted = 2 * BATCH_MAX

    # Order-0 blocks at pages 64i+1, each with a live buddy
    words = wanted + 4
    for index in range(words * word // BATCH_MAX):
        env.send(Request(Op.BATCH, order=0, count=BATCH_MAX), index % env.streams)
    await drain_pool(env)
    pages = [p for p, o in sorted(env.model.live.items()) if o == 0 and p % word == 1 and env.model.live.get(p - 1) == 0]
    if len(pages) < wanted:
        env.fail(f"only {len(pages)} order-0 blocks at pages 64i+1 with a live buddy")
    await scattered_batches(env, pages[:wanted], leaf_word_refill(build.num_pages), "one block in each of 32 leaf words")
    await env.restart()

    # Order-0 blocks at pages 4096i, one in each level-1 word, which needs 2^17 pages
    summary = word * word
    if build.num_pages >= wanted * summary:
        refill = level1_word_refill(build.num_pages)
        await drain_pool(env)
        pages = []
        for index in range(wanted):
            base = index * summary
            block, buddy = await carve(env, 0, base=base)
            env.expect(await env.do(Request(Op.ALLOC, order=0)), Status.OK, [buddy])
            await drain_pool(env)
            pages.append(block)
        await scattered_batches(env, pages, refill, "one block in each of 32 level-1 words", "level-1 words")
    else:
        dut._log.info("one block per level-1 word needs %d pages, so that layout is not run on this build", wanted * summary)
    await env.restart()

    # One free page in every leaf word that has an unreserved page
    await drain_pool(env)
    pages = await every_leaf_word_pool(env, LEAF_WORD_POOL_LIMIT)
    batches = len(pages) // BATCH_MAX
    if batches < 3:
        env.fail(f"only {len(pages)} leaf words could be given a free page")
    await quiet(env)
    unheld, held = turn_bounds(env, leaf_word_refill(build.num_pages))
    layout = f"one free page in each of {len(pages)} leaf words"

    # A batch on the quiet engine, then one that rises once it is accepted,
    # so that it holds the turn from its first valid cycle and waits for the walker
    first = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
    while first.accept_cycle is None:
        await env.cycles(1)
    second = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 1 % env.streams)
    await env.settle()

    # The rest back to back on every stream, so the turn passes between them
    rest = [env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), index % env.streams) for index in range(batches - 2)]
    await env.settle()
    tickets = [first, second] + rest
    taken = []
    for ticket in sorted(tickets, key=lambda t: t.sequence):
        env.expect(ticket, Status.OK)
        taken.extend(ticket.pages)
    if taken != pages[: batches * BATCH_MAX]:
        env.fail(f"batches over one free page per leaf word returned {taken[:4]}, expected {pages[:4]}")
    if second.present_cycle != first.accept_cycle + 1:
        env.fail(f"the second batch rose at cycle {second.present_cycle}, not in the cycle after the first one's acceptance at {first.accept_cycle}")
    env.measure_turn_holds([first], unheld, f"{layout}, batch on a quiet engine", state="quiet engine")
    env.measure_turn_holds([second], held, f"{layout}, batch right behind it")
    env.measure_turn_holds(rest, held, f"{layout}, full batches back to back")
    dut._log.info(
        "%d batches over %d leaf words below page %d, H %d and %d: port hold %s, valid to response %s, latency %s cycles",
        batches,
        len(pages),
        min(LEAF_WORD_POOL_LIMIT, build.num_pages),
        unheld,
        held,
        [t.port_hold for t in tickets],
        [t.from_valid for t in tickets],
        [t.latency for t in tickets],
    )
    await env.restart()
    await env.finish()


def smallest_free_order(model: BuddyModel, order: int) -> int | None:
    for level in range(order, model.max_order):
        if model.free_count(level):
            return level
    return None


@tkv_test()
async def test_batch_free_alloc_sequence(dut):
    """A batch, a free of an unrelated order-3 block and an order-1 allocation, back to back."""
    env = await Env.create(dut, seed=51, budget=300_000, name="batch free alloc sequence")
    if env.build.max_order - 1 < 3:
        env.fail("the sequence needs an order-3 block")
    rounds = {}

    for variant in ("order 1 free", "orders 1 and 2 empty"):
        await drain_pool(env)

        # Sixteen free order-0 blocks for the batch, each with a live buddy.
        # The order-3 pair is taken last, because on a build whose top order
        # is 3 it is two top blocks that a later carve would split.
        zeros = await take_blocks(env, 0, 2 * BATCH_MAX)
        if variant == "order 1 free":
            ones = await live_buddies(env, 1)
        order3 = await live_buddies(env, 3)
        await free_with_live_buddy(env, zeros, 0, BATCH_MAX)
        if variant == "order 1 free":
            await free_with_live_buddy(env, [ones[1]], 1, 1)
        page = order3[0]

        # The plan must come out as intended, or the sequence tests nothing
        model = clone(env)
        model.apply(Op.BATCH, 0, BATCH_MAX, 0)
        if model.free_count(0) != 0 or smallest_free_order(model, 0) not in (None, 1):
            env.fail(f"setup left the batch reading above order 0: free state {free_state(model)}")
        status = model.apply(Op.FREE, 3, 0, page)[0]
        merged = page not in model.free_blocks(3)
        source = smallest_free_order(model, 1)
        expected_source = 1 if variant == "order 1 free" else 3
        if status != Status.OK or source != expected_source:
            env.fail(f"setup gives the order-1 allocation source order {source}, expected {expected_source}")

        batch = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=stagger(env, 0)), lane(env, 0))
        free = env.send(Request(Op.FREE, order=3, page=page, gap=stagger(env, 1)), lane(env, 1))
        alloc = env.send(Request(Op.ALLOC, order=1, gap=stagger(env, 2)), lane(env, 2))
        await env.settle()
        dut._log.info("%s, free %s: %s", variant, "merges" if merged else "does not merge", timeline([batch, free, alloc]))
        env.expect(batch, Status.OK)
        env.expect(free, Status.OK)
        if variant == "order 1 free":
            env.expect(alloc, Status.OK)
        elif alloc.sequence > free.sequence:
            # Only the freed block can serve the allocation
            env.expect(alloc, Status.OK, [page])
        else:
            env.expect(alloc, Status.NO_SPACE, [])
        rounds[variant] = alloc.latency
        if batch.sequence < free.sequence < alloc.sequence and alloc.accept_cycle - batch.accept_cycle <= 4:
            tkv_cover.hit("review.R3")
        dut._log.info("%s: order-1 allocation latency %d cycles, target %d", variant, alloc.latency, ALLOC_BOUND)
        await env.check_free_counts()
        await env.free_all()

    dut._log.info("order-1 allocation latency behind a batch and a free: %s", rounds)
    await env.finish()


@tkv_test()
async def test_batch_fails_after_partial_find(dut):
    """Capacity of N-1 over several orders, a batch of N, then traffic that sees no change."""
    env = await Env.create(dut, seed=54, budget=600_000, name="batch fails after partial find")
    top = env.build.max_order - 1
    # Free blocks as offsets from the batch order
    layouts = ((0, 0, 1, 2), (0, 1, 2, 3), (1, 1, 2), (0, 2, 2))
    cases = 0

    for order in sorted({0, 1, max(0, top - 3)}):
        for layout in layouts:
            if order + max(layout) > top:
                continue
            await reset_pool(env)
            levels = [order + offset for offset in layout]
            below = [level for level in levels if level < top]
            lows = [(await live_buddies(env, level))[0] for level in below]
            for level, page in zip(below, lows):
                await free_with_live_buddy(env, [page], level, 1)
            # A top-order block never merges, and carving would split it
            tops = top_blocks(env)[: levels.count(top)]
            if len(tops) < levels.count(top):
                env.fail("too few live top-order blocks for the layout")
            for index, page in enumerate(tops):
                env.send(Request(Op.FREE, order=top, page=page), lane(env, index))
            await env.settle()
            capacity = sum(1 << offset for offset in layout)
            count = capacity + 1
            if env.model.capacity(order) != capacity:
                env.fail(f"setup gave a capacity of {env.model.capacity(order)} order-{order} blocks, expected {capacity}")
            before = free_state(env.model)
            predicted = clone(env).apply(Op.BATCH, order, capacity, 0)[1]
            await env.check_free_counts()

            # The failed batch, then a batch of what is left and one allocation too many
            failed = env.send(Request(Op.BATCH, order=order, count=count, gap=stagger(env, 0)), lane(env, 0))
            fits = env.send(Request(Op.BATCH, order=order, count=capacity, gap=stagger(env, 1)), lane(env, 1))
            extra = env.send(Request(Op.ALLOC, order=order, gap=stagger(env, 2)), lane(env, 2))
            await env.settle()
            dut._log.info("batch of %d at order %d over orders %s: %s", count, order, levels, timeline([failed, fits, extra]))
            env.expect(failed, Status.NO_SPACE, [])
            if fits.sequence > failed.sequence:
                env.expect(fits, Status.OK, predicted)
            if extra.sequence > max(failed.sequence, fits.sequence):
                env.expect(extra, Status.NO_SPACE, [])

            # Give the blocks back, so the pool is as before the failed batch
            for index, page in enumerate(sorted(p for t in (fits, extra) if t.status == Status.OK for p in t.pages)):
                env.send(Request(Op.FREE, order=order, page=page), lane(env, index))
            await env.settle()
            if free_state(env.model) != before:
                env.fail("freeing the batch did not restore the free blocks seen before the failed batch")
            await env.check_free_counts()

            # A lone failed batch, then the same batch of the capacity again
            env.expect(await env.do(Request(Op.BATCH, order=order, count=count)), Status.NO_SPACE, [])
            await env.check_free_counts()
            env.expect(await env.do(Request(Op.BATCH, order=order, count=capacity), lane(env, 1)), Status.OK, predicted)
            env.expect(await env.do(Request(Op.BATCH, order=order, count=1)), Status.NO_SPACE, [])
            await env.check_free_counts()
            cases += 1

    if not cases:
        env.fail("no layout fits this build")
    await env.free_all()
    await env.finish()
