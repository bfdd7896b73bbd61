"""Directed cases for cover points that the other tests leave unhit."""

from __future__ import annotations

import tkv_cover
from tkv_env import BATCH_MAX, Env, Request, Ticket, tkv_test
from tkv_helpers import lane, make_region, timeline, usable_region
from tkv_model import Op, Status
from tkv_traffic import drain_pool, top_blocks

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


# Ages from which the other tests find no request inside on demand
LONG_AGE = 14


async def free_behind_waiting_batch(env: Env) -> list[Ticket]:
    """Sixteen queued order-0 blocks and nothing else free, then a free that
    misses the queue, an allocation, a batch of 16 that waits for the walker
    and a second free, one cycle apart on four streams or back to back on
    fewer. These are the longest-lived requests seen at 2^14 pages."""
    await drain_pool(env)
    base = usable_region(env, 64)
    await make_region(env, base, 64, 0)
    for index in range(BATCH_MAX):
        env.send(Request(Op.FREE, order=0, page=base + 2 * index + 1), lane(env, index))
    await env.settle()
    await env.check_free_counts()
    await env.cycles(64)
    spread = env.streams >= 4
    requests = [
        Request(Op.FREE, order=0, page=base + 2 * BATCH_MAX + 1),
        Request(Op.ALLOC, order=0),
        Request(Op.BATCH, order=0, count=BATCH_MAX),
        Request(Op.FREE, order=0, page=base + 2 * BATCH_MAX + 3),
    ]
    tickets = []
    for index, request in enumerate(requests):
        request.gap = index if spread else 0
        tickets.append(env.send(request, index if spread else 0))
    return tickets


def same_request(one: Ticket, two: Ticket) -> bool:
    first, second = one.request, two.request
    return (one.stream, first.op, first.order, first.count, first.page) == (two.stream, second.op, second.order, second.count, second.page)


@tkv_test()
async def test_reset_at_long_ages(dut):
    """A burst whose requests stay inside 16 cycles or more, run once to find
    its latencies, then run again from reset with a reset at every age from
    14 up that its longest-lived request reaches, and the pool checked
    after each reset."""
    env = await Env.create(dut, seed=102, budget=400_000, name="reset at long ages")
    build = env.build
    env.set_backpressure([1.0] * env.streams)

    # Every run starts from a reset of the same length, so the rerun repeats the probe cycle for cycle
    await env.reset(cycles=2)
    burst = await free_behind_waiting_batch(env)
    await env.settle()
    burst.sort(key=lambda t: t.sequence)
    position, target = max(enumerate(burst), key=lambda item: item[1].latency)
    top_age = target.latency - 2
    dut._log.info("probe: %s", timeline(burst))

    for age in range(LONG_AGE, top_age + 1):
        await env.reset(cycles=2)
        again = await free_behind_waiting_batch(env)
        while sum(t.accept_cycle is not None for t in again) <= position:
            await env.cycles(1)
        accepted = sorted((t for t in again if t.accept_cycle is not None), key=lambda t: t.sequence)
        if not all(same_request(one, two) for one, two in zip(burst, accepted)):
            env.fail("the rerun accepted its requests in another order than the probe")
        rerun = accepted[position]
        await env.cycles(age)
        inside = rerun.response_cycle is None
        point = f"in_flight_at_reset.{age}"
        before = tkv_cover.COVERAGE.hits[point]
        await env.reset(cycles=2)
        hit = tkv_cover.COVERAGE.hits[point] > before
        dut._log.info("reset %d cycles after the acceptance of %s: %s", age, rerun.request.describe(), "inside" if hit else "not inside")
        if not inside or not hit:
            env.fail(
                f"{rerun.request.describe()} answered {target.latency} cycles after acceptance in the probe, "
                f"but a reset at age {age} in the rerun did not find it inside"
            )
        if not env.model.is_initial():
            env.fail("the model was not rebuilt by the reset")
        await env.check_free_counts()

    if top_age < LONG_AGE:
        dut._log.info("no request stayed inside %d cycles on this build, so no reset at a long age was made", LONG_AGE + 2)

    # The pool after the last reset serves and takes back every order
    for order in range(build.max_order):
        env.send(Request(Op.ALLOC, order=order), lane(env, order))
    await env.settle()
    await env.free_all()
    await env.finish()
