"""Frees, merging and the rejected frees at the top level."""

from __future__ import annotations

from tkv_env import Env, Request, tkv_test
from tkv_helpers import other_stream, race
from tkv_model import Op, Status
from tkv_traffic import carve, drain_pool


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
