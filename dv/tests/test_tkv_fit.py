"""Lone stream grants right behind a repeat, with 1 to 15 spare queue entries."""

from __future__ import annotations

from typing import Optional

from tkv_env import BATCH_MAX, Env, Request, Ticket, tkv_test
from tkv_helpers import make_region, usable_region
from tkv_model import Op, Status
from tkv_traffic import drain_pool

# Entries of one order's free queue
QUEUE_DEPTH = 16


def timeline(tickets: list[Ticket]) -> str:
    return "; ".join(
        f"{t.request.describe()} presented {t.present_cycle}, accepted {t.accept_cycle}, latency {t.latency}" for t in tickets
    )


async def give_back(env: Env, tickets: list[Ticket]) -> None:
    """Free every block the tickets allocated and wait for the queues to refill."""
    pages = [(page, t.request.order) for t in tickets if t.request.op != Op.FREE for page in t.pages]
    for page, order in pages:
        env.send(Request(Op.FREE, order=order, page=page), 0)
    await env.settle()
    await env.wait_idle()


def _spare_room_not_run(build) -> Optional[str]:
    # The last batch is accepted with the FREE and the first batch outstanding
    if build.rsp_slots < 3:
        return f"the last batch needs a third response slot, and RSP_SLOTS is {build.rsp_slots}"
    return None


@tkv_test(not_run=_spare_room_not_run)
async def test_lone_batch_in_spare_room(dut):
    """A FREE, a BATCH of c blocks at the top order taken on the repeat grant
    that follows it, and a BATCH of 16 - c right behind. The top order has
    at least 32 free blocks and every lower order at most 16. After the FREE
    every queue can still give a full batch or holds every free block of
    its order, and the last batch needs no more queue entries than the
    first one left spare. The interface then gives the repeat in the cycle
    after the FREE, one idle cycle after it, and the acceptance of the last
    batch in the cycle after its valid rises."""
    env = await Env.create(dut, seed=211, budget=200_000, name="lone batch in spare room")
    build = env.build
    top = build.max_order - 1

    # Every order below the top is held whole in its queue, and the top queue is full
    model = env.model
    crowded = [order for order in range(top) if model.free_count(order) > QUEUE_DEPTH]
    if crowded or model.free_count(top) < 2 * QUEUE_DEPTH:
        env.fail(f"the pool does not fit the case: free counts {[model.free_count(o) for o in range(build.max_order)]}")

    for first in range(1, BATCH_MAX):
        second = QUEUE_DEPTH - first
        held = await env.do(Request(Op.ALLOC, order=0))
        env.expect(held, Status.OK)
        await env.wait_idle()

        free = env.send(Request(Op.FREE, order=0, page=held.pages[0], gap=0), 0)
        batches = [env.send(Request(Op.BATCH, order=top, count=count, gap=0), 0) for count in (first, second)]
        await env.settle()
        tickets = [free] + batches
        for ticket in tickets:
            env.expect(ticket, Status.OK)
        dut._log.info("batches of %d and %d: %s", first, second, timeline(tickets))

        if batches[0].accept_cycle != free.accept_cycle + 1:
            env.fail(f"the stream lost its ready after a FREE with every queue full or whole: {timeline(tickets)}")
        if batches[1].present_cycle != batches[0].accept_cycle + 1:
            env.fail(f"the testbench presented the second batch late: {timeline(tickets)}")
        if batches[1].accept_cycle != batches[1].present_cycle + 1:
            env.fail(
                f"a lone BATCH of {second} with {second} spare entries left by the batch before it was not "
                f"accepted in the cycle after its valid rose: {timeline(tickets)}"
            )
        await give_back(env, tickets)

    await env.free_all()
    await env.finish()


@tkv_test()
async def test_lone_batch_behind_free_insert(dut):
    """Sixteen free order-0 blocks, all queued, then a FREE of a seventeenth
    below them, an ALLOC, and two batches at order 0 that need every free
    block between them. The FREE's insert pushes the last queued block out
    to the bitmap. With a gap of two or three cycles before the ALLOC the
    insert lands while the ALLOC is in acceptance, and the second batch
    comes right behind a repeat while the queue is one block short. The
    port may hold that batch or let it wait inside for the walker, so only
    the responses and the latency bounds are checked here."""
    env = await Env.create(dut, seed=212, budget=400_000, name="lone batch behind free insert")
    blocks = QUEUE_DEPTH + 1

    # Seventeen free order-0 blocks with live buddies, then the lowest taken again
    await drain_pool(env)
    base = usable_region(env, 64)
    await make_region(env, base, 2 * blocks, 0)
    for index in range(blocks):
        env.send(Request(Op.FREE, order=0, page=base + 2 * index + 1), 0)
    await env.settle()
    env.expect(await env.do(Request(Op.ALLOC, order=0)), Status.OK, [base + 1])
    await env.wait_idle()

    # The gap moves the ALLOC against the FREE's insert
    for gap in range(6):
        for first, second in ((8, 8), (4, 12), (14, 2)):
            free = env.send(Request(Op.FREE, order=0, page=base + 1, gap=0), 0)
            single = env.send(Request(Op.ALLOC, order=0, gap=gap), 0)
            batches = [env.send(Request(Op.BATCH, order=0, count=count, gap=0), 0) for count in (first, second)]
            await env.settle()
            tickets = [free, single] + batches
            for ticket in tickets:
                env.expect(ticket, Status.OK)
            dut._log.info("gap %d, batches of %d and %d: %s", gap, first, second, timeline(tickets))

            await give_back(env, tickets)
            env.expect(await env.do(Request(Op.ALLOC, order=0)), Status.OK, [base + 1])
            await env.wait_idle()

    await env.free_all()
    await env.finish()
