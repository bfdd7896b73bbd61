"""Frees, merging and merge chains at the top level."""

from __future__ import annotations

import random

import tkv_cover
from tkv_env import Env, Request, tkv_test
from tkv_helpers import (
    clone,
    free_state,
    lane,
    make_live,
    make_region,
    other_stream,
    race,
    reset_pool,
    timeline,
    usable_region,
)
from tkv_model import Op, Status
from tkv_targets import free_bound
from tkv_traffic import carve, drain_pool, top_blocks


@tkv_test()
async def test_merge_every_order(dut):
    env = await Env.create(dut, seed=21, budget=200_000, name="merge every order")
    build = env.build
    top = build.max_order - 1
    await drain_pool(env)

    for order in range(top):
        # Two buddies carved from one top block, freed in both orders
        for swap in (False, True):
            low, high = await carve(env, order)
            env.expect(await env.do(Request(Op.ALLOC, order=order)), Status.OK, [high])
            first, second = (high, low) if swap else (low, high)
            env.expect(await env.do(Request(Op.FREE, order=order, page=first)), Status.OK)
            if first not in env.model.free_blocks(order):
                env.fail(f"block {first} merged at order {order} while its buddy was live")
            env.expect(await env.do(Request(Op.FREE, order=order, page=second), other_stream(env, 0)), Status.OK)
            if low not in env.model.free_blocks(top):
                env.fail(f"freeing both order-{order} buddies at {low} did not merge up to the top order")
            await env.check_free_counts()
            await drain_pool(env)

    # Top-order blocks never merge
    pages = sorted(page for page, order in env.model.live.items() if order == top)[:2]
    for page in pages:
        env.expect(await env.do(Request(Op.FREE, order=top, page=page)), Status.OK)
    if env.model.free_blocks(top) != pages:
        env.fail(f"top-order frees of {pages} left {env.model.free_blocks(top)} free")
    await env.restart()
    await env.finish()


@tkv_test()
async def test_free_errors(dut):
    env = await Env.create(dut, seed=22, budget=60_000, name="free errors")
    build = env.build
    top = build.max_order - 1

    live = {}
    for order in range(build.max_order):
        ticket = await env.do(Request(Op.ALLOC, order=order))
        live[order] = ticket.pages[0]

    cases = []

    # Range
    for order in range(build.max_order):
        cases.append((Request(Op.FREE, order=order, page=build.num_pages), Status.BAD_RANGE))
    cases.append((Request(Op.FREE, order=0, page=(1 << 32) - 1), Status.BAD_RANGE))
    cases.append((Request(Op.FREE, order=0, page=1 << 20), Status.BAD_RANGE))
    # BAD_RANGE comes before MISALIGNED
    cases.append((Request(Op.FREE, order=2, page=build.num_pages + 1), Status.BAD_RANGE))

    # Alignment
    for order in range(1, build.max_order):
        cases.append((Request(Op.FREE, order=order, page=live[order] + (1 << (order - 1))), Status.MISALIGNED))
        cases.append((Request(Op.FREE, order=order, page=1), Status.MISALIGNED))

    # Pages that start no live block
    if live[0] + 1 not in env.model.live:
        cases.append((Request(Op.FREE, order=0, page=live[0] + 1), Status.NOT_ALLOCATED))
    for page, order in env.model.initial_blocks[-3:]:
        if page not in env.model.live:
            cases.append((Request(Op.FREE, order=order, page=page), Status.NOT_ALLOCATED))

    # Live blocks named with another order
    for order, page in live.items():
        for other in range(build.max_order):
            if other != order and page % (1 << other) == 0:
                cases.append((Request(Op.FREE, order=other, page=page), Status.WRONG_ORDER))

    # Reserved pages inside the pool
    for base, count in build.reserved:
        for page in (base, base + count - 1):
            if count and page < build.num_pages and env.model.is_reserved(page):
                cases.append((Request(Op.FREE, order=0, page=page), Status.NOT_ALLOCATED))
                aligned = page & ~((1 << top) - 1)
                if env.model.is_reserved(aligned):
                    cases.append((Request(Op.FREE, order=top, page=aligned), Status.NOT_ALLOCATED))

    tickets = [(env.send(request, index % env.streams), status) for index, (request, status) in enumerate(cases)]
    await env.settle()
    for ticket, status in tickets:
        env.expect(ticket, status, [])
    if dict(env.model.live) != {page: order for order, page in live.items()}:
        env.fail("a rejected free changed the live blocks")
    await env.check_free_counts()

    # Double free of every order
    for order, page in live.items():
        env.expect(await env.do(Request(Op.FREE, order=order, page=page)), Status.OK)
        env.expect(await env.do(Request(Op.FREE, order=order, page=page)), Status.NOT_ALLOCATED)
    if not env.model.is_initial():
        env.fail("the pool did not return to its initial blocks")
    await env.check_free_counts()
    await env.finish()


@tkv_test()
async def test_double_free_back_to_back(dut):
    """Two frees of one block in consecutive cycles, at every order."""
    env = await Env.create(dut, seed=23, budget=80_000, name="double free back to back")
    build = env.build

    for order in range(build.max_order):
        for offset in (0, 1, -1):
            ticket = await env.do(Request(Op.ALLOC, order=order))
            page = ticket.pages[0]
            one, two = await race(env, Request(Op.FREE, order=order, page=page), Request(Op.FREE, order=order, page=page), offset)
            statuses = sorted([one, two], key=lambda t: t.sequence)
            env.expect(statuses[0], Status.OK)
            env.expect(statuses[1], Status.NOT_ALLOCATED)

        # A double free and a wrong-order free of one block in one window
        ticket = await env.do(Request(Op.ALLOC, order=order))
        page = ticket.pages[0]
        wrong = order - 1 if order else order + 1
        if page % (1 << wrong) == 0:
            first = env.send(Request(Op.FREE, order=order, page=page, gap=0), 0)
            second = env.send(Request(Op.FREE, order=wrong, page=page, gap=0), other_stream(env, 0))
            third = env.send(Request(Op.FREE, order=order, page=page, gap=1), 0)
            await env.settle()
            ordered = sorted([first, second, third], key=lambda t: t.sequence)
            for ticket in ordered:
                if ticket.status != ticket.expected_status:
                    env.fail(f"{ticket.request.describe()} returned {ticket.status}")
        if not env.model.is_initial():
            await env.free_all()
    await env.check_free_counts()
    await env.finish()


@tkv_test()
async def test_free_buddy_back_to_back(dut):
    """A free followed by a free of its buddy merges, on a drained pool."""
    env = await Env.create(dut, seed=24, budget=400_000, name="free buddy back to back")
    build = env.build
    await drain_pool(env)

    for order in range(build.max_order - 1):
        for offset in (0, 1, -1):
            low, high = await carve(env, order)
            ticket = await env.do(Request(Op.ALLOC, order=order))
            env.expect(ticket, Status.OK, [high])
            one, two = await race(env, Request(Op.FREE, order=order, page=low), Request(Op.FREE, order=order, page=high), offset)
            env.expect(one, Status.OK)
            env.expect(two, Status.OK)
            # Both halves and every split remainder merge back to the top block
            if low not in env.model.free_blocks(build.max_order - 1):
                env.fail(f"frees of buddies {low} and {high} at order {order} did not merge to the top order")
            await env.check_free_counts()
            await drain_pool(env)
    await env.restart()
    await env.finish()


@tkv_test()
async def test_free_merges_with_split_tails(dut):
    """An allocation splits the lowest block at page 0, and the next request frees page 0."""
    env = await Env.create(dut, seed=52, budget=400_000, name="free merges with split tails")
    first_page, first_order = env.model.initial_blocks[0]
    if first_page != 0:
        env.fail("page 0 is reserved in this build")
    sources = sorted(order for order in {1, 2, first_order} if 1 <= order <= first_order)
    # Gaps of the allocation and the free, so the free lands after, with or before the allocation
    placements = ((0, 1), (0, 0), (1, 0))
    orders_seen = {"free after alloc": 0, "free before alloc": 0}

    for source in sources:
        for alloc_gap, free_gap in placements:
            await reset_pool(env)

            # Only the order-source block at page 0 stays free
            live_order = env.model.live.get(0)
            if live_order is None or live_order < source:
                env.fail(f"page 0 is live at order {live_order}, order {source} or above needed")
            env.expect(await env.do(Request(Op.FREE, order=live_order, page=0)), Status.OK)
            if source < live_order:
                env.expect(await env.do(Request(Op.ALLOC, order=source)), Status.OK, [0])
                await drain_pool(env)
                env.expect(await env.do(Request(Op.FREE, order=source, page=0)), Status.OK)
            state = free_state(env.model)
            if state[source] != [0] or any(state[order] for order in range(env.build.max_order) if order != source):
                env.fail(f"setup left free blocks {state} instead of only page 0 at order {source}")

            # The allocation returns page 0, and the free names that page
            predicted = clone(env).apply(Op.ALLOC, 0, 0, 0)[1]
            if predicted != [0]:
                env.fail(f"the model gives page {predicted} for the order-0 allocation, expected page 0")
            if env.streams > 1:
                alloc = env.send(Request(Op.ALLOC, order=0, gap=alloc_gap), lane(env, 0))
                free = env.send(Request(Op.FREE, order=0, page=predicted[0], gap=free_gap), lane(env, 1))
                follow = env.send(Request(Op.ALLOC, order=source, gap=max(alloc_gap, free_gap) + 1), lane(env, 2))
            else:
                first, second = (Request(Op.ALLOC, order=0, gap=0), Request(Op.FREE, order=0, page=predicted[0], gap=0))
                if alloc_gap > free_gap:
                    first, second = second, first
                one = env.send(first, 0)
                two = env.send(second, 0)
                alloc, free = (one, two) if first.op == Op.ALLOC else (two, one)
                follow = env.send(Request(Op.ALLOC, order=source, gap=0), 0)
            await env.settle()

            dut._log.info("split of order %d at page 0: %s", source, timeline([alloc, free, follow]))

            # Round robin may put the follow-up allocation ahead of a stream that waited
            if alloc.sequence < follow.sequence:
                env.expect(alloc, Status.OK, [0])
            if free.sequence > alloc.sequence:
                orders_seen["free after alloc"] += 1
                env.expect(free, Status.OK)
                # The free merged with every tail, so the block is whole again
                if follow.sequence > free.sequence:
                    env.expect(follow, Status.OK, [0])
            else:
                orders_seen["free before alloc"] += 1
                env.expect(free, Status.NOT_ALLOCATED)
                if alloc.sequence < follow.sequence:
                    env.expect(follow, Status.NO_SPACE, [])
            await env.check_free_counts()

            # Allocations of every order up to the source show the state left behind
            for order in range(source + 1):
                env.send(Request(Op.ALLOC, order=order), lane(env, order))
            await env.check_free_counts()

    dut._log.info("free of page 0 next to the split: %s", orders_seen)
    if not orders_seen["free after alloc"]:
        env.fail("no free of page 0 was accepted after the allocation that split its block")
    await env.free_all()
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
