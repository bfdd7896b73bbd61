"""Requests that meet on one block or buddy pair in consecutive cycles."""

from __future__ import annotations

import tkv_cover
from tkv_env import BATCH_MAX, Env, Request, tkv_test
from tkv_helpers import first_of, race
from tkv_model import Op, Status
from tkv_traffic import carve, drain_pool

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
