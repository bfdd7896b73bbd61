"""Request port rules at the top level: the allocation turn, holds, response slots and lone-stream grants."""

from __future__ import annotations

import random
from collections import Counter, deque
from typing import Optional

import cocotb
from cocotb.triggers import RisingEdge

from tkv_apb import RegisterPort
from tkv_env import ALLOCATING, BATCH_MAX, Env, Request, TestbenchError, Ticket, tkv_test
from tkv_helpers import free_blocks, make_region, ordered, usable_region
from tkv_model import BuddyModel, Op, Status
from tkv_targets import ALLOC_BOUND, free_bound, idle_drain_bound, level1_word_refill, turn_hold_bound
from tkv_traffic import RandomTraffic, StreamSource, drain_pool, order_weights, top_blocks

ADDR_CTRL = 0x00C
ADDR_RSV_BASE = 0x040
ADDR_RSV_COUNT = 0x060
CTRL_REINIT = 1 << 0

# The turn is taken from the registered inputs, the grant and one FREE
# granted in the cycle in which a wait starts
TURN_START_CYCLES = 3


def free_pages(env: Env, pages: list[int], order: int) -> list[Ticket]:
    return [env.send(Request(Op.FREE, order=order, page=page), index % env.streams) for index, page in enumerate(pages)]


async def write_ranges(env: Env, ranges: list[tuple[int, int]]) -> None:
    for index in range(env.build.num_rsv):
        base, count = ranges[index] if index < len(ranges) else (0, 0)
        for address, value in ((ADDR_RSV_BASE + 4 * index, base), (ADDR_RSV_COUNT + 4 * index, count)):
            if await env.apb.write_error(address, value):
                env.fail(f"write of {value} to 0x{address:03x} returned PSLVERR")


async def rebuild(env: Env, ranges: list[tuple[int, int]]) -> None:
    """Write CTRL.REINIT, then poll STATUS back to back. The environment
    times every STATUS read against the bound."""
    env.budget += env.init_budget()
    await env.apb.access(ADDR_CTRL, write=True, data=CTRL_REINIT)
    env.note_reinit(env.apb.access_cycle)
    build = env.build
    env.scoreboard.model = BuddyModel(build.num_pages, build.max_order, reserved=ranges)
    timed = len(env.init_cycles)
    env.first_ready_cycle = None
    await env.wait_init()
    if len(env.init_cycles) == timed:
        env.fail(f"the rebuild after the REINIT write of cycle {env.apb.access_cycle} was not timed")


@tkv_test()
async def test_port_reinit_time(dut):
    """Rebuilds from CTRL.REINIT on an idle block, timed from the write."""
    env = await Env.create(dut, seed=121, budget=200_000, name="reinit time")
    build = env.build
    rng = random.Random(1211)
    pages = build.num_pages
    cases = [
        [],
        [(5, 6), (pages // 2 + 3, 1), (pages - 7, 100)],
        [(rng.randrange(pages), rng.randrange(1, pages // 8)) for _ in range(build.num_rsv)],
    ]
    for ranges in cases:
        ranges = ranges[: build.num_rsv]
        await write_ranges(env, ranges)
        await rebuild(env, ranges)
        await env.check_free_counts()
        dut._log.info("reserved ranges %s: %d initial blocks, busy for %d cycles", ranges, len(env.model.initial_blocks), env.init_cycles[-1])
    await env.restart()
    await env.finish()


@tkv_test()
async def test_port_turn_among_free_flood(dut):
    """An allocation that needs nothing outside the stocked queues, presented
    alone among FREEs that every other stream presents back to back and
    that are refused at decode, so no merge is pending. It holds the turn
    from its first cycle and must be accepted within 3 + (NUM_STREAMS - 1)."""
    env = await Env.create(dut, seed=122, budget=300_000, name="turn among free flood")
    build = env.build
    rng = random.Random(1221)
    bound = TURN_START_CYCLES + env.streams - 1
    flooding = list(range(1, env.streams))

    def flood(stream: int) -> Request:
        if rng.random() < 0.5:
            return Request(Op.FREE, order=rng.randrange(build.max_order), page=build.num_pages + rng.randrange(1 << 16), gap=0)
        order = rng.randrange(1, build.max_order)
        return Request(Op.FREE, order=order, page=(rng.randrange(build.num_pages >> order) << order) + 1, gap=0)

    worst = None
    timed = 0
    for _ in range(24):
        # Quiet cycles, so that every queue is stocked again
        await env.settle()
        await env.cycles(64)
        model = env.model
        orders = [m for m in range(build.max_order) if model.capacity(m)]
        if not orders:
            break
        order = rng.choice(orders)
        count = rng.randint(1, min(BATCH_MAX, model.capacity(order)))
        request = Request(Op.ALLOC, order=order) if rng.random() < 0.5 else Request(Op.BATCH, order=order, count=count)
        for stream in flooding:
            env.drivers[stream].source = flood
        request.gap = rng.randrange(2, 12) if flooding else 0
        ticket = env.send(request, 0)
        while ticket.accept_cycle is None:
            await env.cycles(1)
        for stream in flooding:
            env.drivers[stream].source = None
        await env.settle()
        env.expect(ticket, Status.OK)
        timed += 1
        hold = ticket.accept_cycle - ticket.present_cycle
        if worst is None or hold > worst[0]:
            worst = (hold, ticket)
        if hold > bound:
            env.fail(
                f"{request.describe()} on stream 0 presented at cycle {ticket.present_cycle} among "
                f"{len(flooding)} flooding streams was accepted at cycle {ticket.accept_cycle}, "
                f"{hold} cycles after taking the turn against 3 + (NUM_STREAMS - 1) = {bound}"
            )
    if worst is None:
        env.fail("no allocation could be placed, so the turn was never timed")
    dut._log.info("%d allocations, longest wait from taking the turn %d cycles against %d", timed, worst[0], bound)
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_port_hold_stops_probing_frees(dut):
    """A batch of 16 at order 0 right behind another takes the queue's last
    blocks away, so the second one is held for the walker. Other streams
    present order-0 FREEs back to back, and none may be accepted from three
    cycles after the second batch takes the turn until it is accepted."""
    env = await Env.create(dut, seed=123, budget=400_000, name="hold stops probing frees")
    build = env.build
    if env.streams < 2:
        dut._log.info("one stream cannot present a FREE beside its own batch, so the rule has nothing to decide here")
        await env.finish()
        return

    rounds = 2
    for round_index in range(rounds):
        await drain_pool(env)
        words = 32
        base = usable_region(env, 64 * words)
        await make_region(env, base, 64 * words, 0)

        # One free block per leaf word, the 16 lowest queued and the rest in the bitmap
        free_pages(env, [base + 64 * w + 1 for w in range(words)], 0)
        await env.settle()
        await env.check_free_counts()
        await env.cycles(64)

        # Order-0 FREEs with live buddies, so none merges
        probing = [base + 64 * w + 2 * k + 3 for k in range(4) for w in range(words)]
        random.Random(1231 + round_index).shuffle(probing)
        per_stream = len(probing) // (env.streams - 1)
        for index in range(1, env.streams):
            for page in probing[(index - 1) * per_stream : index * per_stream]:
                env.send(Request(Op.FREE, order=0, page=page, gap=0), index)
        first = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=round_index), 0)
        second = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
        await env.settle()

        for ticket in (first, second):
            env.expect(ticket, Status.OK)
        turn = max(second.present_cycle, first.accept_cycle + 1)
        window = (turn + TURN_START_CYCLES, second.accept_cycle)
        frees = [t for t in env.scoreboard.history if t.request.op == Op.FREE and t.request.order == 0 and t.accept_cycle is not None]
        late = [t for t in frees if window[0] <= t.accept_cycle < window[1]]
        kept = [t for t in frees if t.present_cycle < window[1] <= t.accept_cycle]
        dut._log.info(
            "round %d: second batch took the turn at cycle %d and was accepted at cycle %d, %d order-0 FREEs accepted "
            "in between and %d presented then and accepted after it",
            round_index,
            turn,
            second.accept_cycle,
            len(late),
            len(kept),
        )
        if window[1] - window[0] < 1:
            env.fail(
                f"the second batch was accepted at cycle {second.accept_cycle}, {second.accept_cycle - turn} cycles after "
                "taking the turn, so it was never held and the rule was not exercised"
            )
        if not late and not kept:
            env.fail("no order-0 FREE was presented while the second batch was held, so the rule was not exercised")
        if late:
            names = "; ".join(f"page {t.request.page} on stream {t.stream} at cycle {t.accept_cycle}" for t in late[:6])
            env.fail(
                f"the second batch of 16 at order 0 held from cycle {turn} to cycle {second.accept_cycle}, and "
                f"{len(late)} order-0 FREEs were accepted from cycle {window[0]}: {names}"
            )
        await env.restart()
    await env.finish()


@tkv_test()
async def test_port_lone_repeat(dut):
    """A lone stream with every free block in the queues and a response slot
    to spare after an acceptance keeps its ready for the next cycle, so its
    next request, presented in that cycle, is accepted there."""
    env = await Env.create(dut, seed=125, budget=300_000, name="lone repeat")
    build = env.build
    slots = build.rsp_slots
    top = build.max_order - 1

    # At most 16 free blocks at every order, all of them queued after quiet cycles
    await drain_pool(env)
    base = usable_region(env, 64)
    await make_region(env, base, 64, 0)
    free_pages(env, [base + 2 * i + 1 for i in range(12)], 0)
    await env.settle()
    spare = [page for page, order in sorted(env.model.live.items()) if order == top and not page <= base < page + (1 << top)]
    free_pages(env, spare[:2], top)
    await env.settle()
    await env.check_free_counts()
    await env.cycles(64)

    # Largest free count of any order after each acceptance
    most: dict[int, int] = {}
    scoreboard = env.scoreboard

    def on_accept(cycle: int, ticket: Ticket, accept=scoreboard.on_accept) -> None:
        accept(cycle, ticket)
        most[id(ticket)] = max(env.model.free_count(m) for m in range(build.max_order))

    scoreboard.on_accept = on_accept
    tickets = [env.send(Request(Op.ALLOC, order=0, gap=0), 0) for _ in range(24)]
    await env.settle()
    scoreboard.on_accept = type(scoreboard).on_accept.__get__(scoreboard)
    for ticket in tickets:
        env.expect(ticket, Status.OK)

    # A slot is counted busy through the cycle after its response is taken
    judged = repeats = 0
    for index, (ticket, following) in enumerate(zip(tickets, tickets[1:])):
        accepted = ticket.accept_cycle
        if index and accepted - tickets[index - 1].accept_cycle == 1:
            continue
        busy = sum(1 for t in tickets[: index + 1] if t.taken_cycle >= accepted - 1)
        if most[id(ticket)] > BATCH_MAX or busy >= slots or following.present_cycle != accepted + 1:
            continue
        judged += 1
        if following.accept_cycle != accepted + 1:
            env.fail(
                f"stream 0 alone was accepted at cycle {accepted} with every free block queued and {busy} of {slots} slots "
                f"busy, and its next request, presented at cycle {following.present_cycle}, was accepted at cycle "
                f"{following.accept_cycle} instead of on a repeat grant"
            )
        repeats += 1
    cycles = [t.accept_cycle for t in tickets]
    dut._log.info("acceptance gaps %s, %d repeats judged", [b - a for a, b in zip(cycles, cycles[1:])], judged)
    if not judged and slots > 1:
        env.fail("no acceptance met the conditions of a repeat grant, so the rule was not exercised")
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_port_rules_exercised(dut):
    """Random traffic with gaps, then a lone stream back to back, so that the
    port rules checked at every acceptance meet their cases: a request
    rising beside another and a stream taken twice within three cycles."""
    env = await Env.create(dut, seed=124, budget=300_000, name="port rules exercised")
    env.set_gaps(0, 3)
    start = len(env.scoreboard.history)
    traffic = RandomTraffic(env, env.build.random_ops // 2, seed=1241)
    traffic.start()
    await env.settle()
    traffic.stop()
    for _ in range(40):
        env.send(Request(Op.ALLOC, order=0, gap=0), 0)
    await env.settle()

    seen: Counter[str] = Counter()
    by_stream: dict[int, list[int]] = {}
    for ticket in env.scoreboard.history[start:]:
        if ticket.rose_among:
            seen["rose beside another"] += 1
        if ticket.accept_cycle == ticket.present_cycle:
            seen["first cycle"] += 1
        by_stream.setdefault(ticket.stream, []).append(ticket.accept_cycle)
    names = {1: "repeat", 2: "two in three cycles"}
    for cycles in by_stream.values():
        for earlier, later in zip(cycles, cycles[1:]):
            seen[names.get(later - earlier, "further apart")] += 1
    dut._log.info("port rule cases met: %s", dict(seen))
    missing = [] if seen["repeat"] or seen["two in three cycles"] else ["a stream taken twice within three cycles"]
    if env.streams > 1 and not seen["rose beside another"]:
        missing.append("a request rising beside another")
    if missing:
        env.fail(f"the traffic never met {', '.join(missing)}, so those port checks did not run")
    await env.free_all()
    await env.finish()


# The last test of the module, because an RTL assertion that fires here
# stops the simulation and fails every test after it
@tkv_test()
async def test_port_reinit_behind_requests(dut):
    """A rebuild written while every stream presents RSP_SLOTS allocations
    back to back, with responses taken at once, so its time counts from the
    last response of the requests accepted before the write. The requests
    still presenting are accepted after the rebuild under the fairness rule."""
    env = await Env.create(dut, seed=126, budget=200_000, name="reinit behind requests")
    build = env.build
    rng = random.Random(1261)
    pages = build.num_pages
    ranges = [(rng.randrange(pages), rng.randrange(1, pages // 8)) for _ in range(build.num_rsv)]
    await write_ranges(env, ranges)
    for stream in range(env.streams):
        for _ in range(build.rsp_slots):
            env.send(Request(Op.ALLOC, order=rng.randrange(build.max_order), gap=0), stream)
    await env.cycles(4)
    if not env.scoreboard.outstanding():
        env.fail("no request was in flight when CTRL.REINIT was written")
    await rebuild(env, ranges)
    await env.settle()
    await env.check_free_counts()
    dut._log.info("reserved ranges %s: %d initial blocks, busy for %d cycles", ranges, len(env.model.initial_blocks), env.init_cycles[-1])
    await env.restart()
    await env.finish()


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


@tkv_test()
async def test_response_slots(dut):
    """A stream whose responses are not taken stops at RSP_SLOTS, and the others go on."""
    env = await Env.create(dut, seed=43, budget=40_000, name="response slots")
    build = env.build
    blocked = 0
    env.set_backpressure([0.0] + [1.0] * (env.streams - 1))
    held = [env.send(Request(Op.ALLOC, order=0), blocked) for _ in range(build.rsp_slots + 3)]
    others = [env.send(Request(Op.ALLOC, order=1), s) for s in range(1, env.streams) for _ in range(4)]
    await env.cycles(200)

    accepted = sum(t.accept_cycle is not None for t in held)
    if accepted != build.rsp_slots:
        env.fail(f"stream {blocked} had {accepted} requests accepted with no response taken, RSP_SLOTS is {build.rsp_slots}")
    for ticket in others:
        if not ticket.done:
            env.fail(f"stream {ticket.stream} was held back by the blocked stream: {ticket.request.describe()} not answered")

    env.set_backpressure([1.0] * env.streams)
    await env.settle()

    # Every stream blocked at once fills its slots, then all are released
    env.set_backpressure([0.0] * env.streams)
    held = [env.send(Request(Op.ALLOC, order=0), s) for s in range(env.streams) for _ in range(build.rsp_slots + 1)]
    await env.cycles(100)
    for s in range(env.streams):
        accepted = sum(t.accept_cycle is not None for t in held if t.stream == s)
        if accepted != build.rsp_slots:
            env.fail(f"stream {s} had {accepted} requests accepted with every stream blocked, RSP_SLOTS is {build.rsp_slots}")
    env.set_backpressure([1.0] * env.streams)
    await env.settle()
    await env.free_all()
    await env.finish()


# A rebuild is written this long before it is wanted, so that the APB access
# can be placed on its cycle
WRITE_LEAD = 16


class Rebuilds:
    """CTRL.REINIT writes on chosen cycles, with the stop of acceptance
    checked from the ports and the cycles that H leaves out."""

    def __init__(self, env: Env, seed: int):
        self.env = env
        self.port = RegisterPort(env, seed)
        # (write cycle, first cycle with a ready after the rebuild)
        self.windows: list[tuple[int, int]] = []
        self.last_write: Optional[int] = None

    def start(self, at: int):
        return cocotb.start_soon(self.port.write(ADDR_CTRL, CTRL_REINIT, at=at))

    def written(self, cycle: int) -> None:
        """Requests accepted up to the write ran on the old pool, and the
        reserved ranges are unchanged, so the new pool is the build's."""
        env = self.env
        build = env.build
        env.budget += env.init_budget()
        env.note_reinit(cycle)
        env.scoreboard.model = BuddyModel(build.num_pages, build.max_order, reserved=build.reserved)
        self.last_write = cycle

    async def finish(self, write: int, what: str) -> int:
        """Wait for the pool, check that no stream was ready or accepted from
        the cycle after the write until the last STATUS read of INIT_BUSY 1,
        and return the first cycle after that with any ready high. A ready
        may wait for a valid, so with nothing presenting the rebuild ends
        for H in the cycle after that read."""
        env = self.env
        timed = len(env.init_cycles)
        await env.wait_init()
        if len(env.init_cycles) == timed:
            env.fail(f"{what}: the rebuild after the REINIT write of cycle {write} was not timed")
        last_busy = env.init_last_busy
        if last_busy is None:
            env.fail(f"{what}: no STATUS read saw INIT_BUSY 1 after the REINIT write of cycle {write}")
        for cycle in range(write + 1, last_busy + 1):
            ready = self.port.req_ready.get(cycle)
            if ready != 0:
                env.fail(f"{what}: o_req_ready {ready} in cycle {cycle}, inside the rebuild written at cycle {write}")
        early = [t for t in env.scoreboard.history if t.accept_cycle is not None and write < t.accept_cycle <= last_busy]
        if early:
            env.fail(f"{what}: {early[0].request.describe()} accepted at cycle {early[0].accept_cycle}, inside the rebuild written at cycle {write}")
        start = env.cycle
        cycle = last_busy + 1
        while True:
            while cycle not in self.port.req_ready:
                if env.cycle - start > env.init_budget():
                    env.fail(f"{what}: no stream was ready within {env.init_budget()} cycles of the end of the rebuild")
                await RisingEdge(env.dut.i_clk)
                env.raise_error()
            if self.port.req_ready[cycle]:
                break
            if not presenting(env, cycle):
                cycle = last_busy + 1
                break
            cycle += 1
        self.windows.append((write, cycle))
        env.last_progress = env.cycle
        env.dut._log.info("%s: first ready in cycle %d, %d cycles after the last STATUS read of INIT_BUSY 1", what, cycle, cycle - last_busy)
        return cycle

    def left_out(self, first: int, last: int) -> int:
        """Cycles from first up to last that H does not count."""
        return sum(max(0, min(resume, last) - max(write, first)) for write, resume in self.windows)


def presenting(env: Env, cycle: int) -> bool:
    """Some stream presented a request in the given cycle."""
    if any(driver.current is not None and driver.current.present_cycle <= cycle for driver in env.drivers):
        return True
    for ticket in reversed(env.scoreboard.history):
        if ticket.accept_cycle is None or ticket.accept_cycle < cycle:
            break
        if ticket.present_cycle is not None and ticket.present_cycle <= cycle:
            return True
    return False


def turn_holds(env: Env, rebuilds: Rebuilds, since: int) -> list[tuple[int, Ticket, int]]:
    """Counted hold of every allocation accepted from the given cycle on, as
    (hold, ticket, cycle the turn was taken). The turn is taken no earlier
    than the presentation and the cycle after the previous allocation's
    acceptance, because a REINIT does not restart the turn and no other
    allocation is accepted while one holds it. Cycles from a write until
    acceptance resumes and cycles with the stream's own oldest response
    held are left out."""
    holds = []
    previous = None
    for ticket in sorted((t for t in env.scoreboard.history if t.accept_cycle is not None), key=lambda t: t.sequence):
        if ticket.request.op not in ALLOCATING:
            continue
        if ticket.accept_cycle >= since and ticket.present_cycle is not None:
            start = ticket.present_cycle if previous is None else max(ticket.present_cycle, previous + 1)
            own = sum(1 for cycle in ticket.own_held_cycles if cycle >= start and not rebuilds.left_out(cycle, cycle + 1))
            hold = ticket.accept_cycle - start - own - rebuilds.left_out(start, ticket.accept_cycle)
            holds.append((hold, ticket, start))
        previous = ticket.accept_cycle
    return holds


async def quiet_engine(env: Env) -> None:
    """Nothing outstanding, and long enough since the last response for every
    map, queue and the order table to have settled."""
    await env.settle()
    await env.wait_idle()
    await env.cycles(idle_drain_bound(env.build.num_pages))


class OwnBlocks(StreamSource):
    """Allocations on every stream, each stream freeing blocks that it got
    since the last REINIT."""

    def __init__(self, env: Env, rebuilds: Rebuilds, seed: int):
        self.env = env
        self.rebuilds = rebuilds
        self.rng = random.Random(seed)
        self.owned: list[list[tuple[int, int]]] = [[] for _ in range(env.streams)]
        self.weights = order_weights(env.build.max_order)

    def on_response(self, ticket: Ticket) -> None:
        write = self.rebuilds.last_write
        if ticket.status != Status.OK or ticket.request.op == Op.FREE or (write is not None and ticket.accept_cycle <= write):
            return
        self.owned[ticket.stream].extend((page, ticket.request.order) for page in ticket.pages)

    def forget(self) -> None:
        for owned in self.owned:
            owned.clear()

    def source(self, stream: int) -> Request:
        rng = self.rng
        owned = self.owned[stream]
        if owned and rng.random() < 0.35:
            page, order = owned.pop(rng.randrange(len(owned)))
            return Request(Op.FREE, order=order, page=page, gap=0)
        order = rng.choices(range(len(self.weights)), self.weights)[0]
        if rng.random() < 0.3:
            return Request(Op.BATCH, order=order, count=rng.randint(2, 6), gap=0)
        return Request(Op.ALLOC, order=order, gap=0)


@tkv_test()
async def test_reinit_turn_fairness(dut):
    """Every stream presents allocations and FREEs back to back, and
    CTRL.REINIT is written on cycles spread over the grant pipeline. At most
    NUM_STREAMS - 1 allocations of other streams may be accepted while one
    waits, counted on through each rebuild, and every allocation must be
    accepted within H of taking the turn with the rebuilds left out."""
    env = await Env.create(dut, seed=901, budget=60_000, name="reinit turn fairness")
    build = env.build
    rng = random.Random(9011)
    rebuilds = Rebuilds(env, 9012)
    traffic = OwnBlocks(env, rebuilds, 9013)
    env.set_backpressure([1.0] * env.streams)
    since = env.cycle

    rounds = 6
    spanned = 0
    widest = 0
    for index in range(rounds):
        traffic.start()
        await env.cycles(rng.randrange(24, 64))
        write = env.cycle + WRITE_LEAD + index
        writer = rebuilds.start(write)
        await writer
        rebuilds.written(write)
        traffic.forget()
        presenting = [s for s, driver in enumerate(env.drivers) if driver.current is not None and driver.current.request.op in ALLOCATING]
        in_flight = [t for t in env.scoreboard.history if t.accept_cycle is not None and t.accept_cycle <= write and (t.response_cycle is None or t.response_cycle > write)]
        what = f"round {index}, REINIT written at cycle {write}"
        resume = await rebuilds.finish(write, what)
        await env.cycles(rng.randrange(80, 160))
        traffic.stop()
        await env.settle()
        spanning = [t for t in env.scoreboard.history if t.request.op in ALLOCATING and t.present_cycle is not None and t.present_cycle <= write < t.accept_cycle]
        spanned += len(spanning)
        widest = max(widest, len({t.stream for t in in_flight}))
        dut._log.info(
            "%s: %d requests in flight on streams %s, allocations presenting on streams %s, acceptance resumed at cycle %d, "
            "%d allocations presented before the write and accepted after it",
            what,
            len(in_flight),
            sorted({t.stream for t in in_flight}),
            presenting,
            resume,
            len(spanning),
        )
    if not spanned:
        env.fail("no allocation presented before a REINIT write was accepted after it, so the turn across a rebuild was not exercised")
    if widest < min(2, env.streams):
        env.fail(f"no REINIT write met requests in flight on two streams, at most {widest}")

    # H with a wait at every order, the slowest refill and the order table
    bound = turn_hold_bound(env.streams, build.max_order, [level1_word_refill(build.num_pages)] * build.max_order, table=True)
    holds = turn_holds(env, rebuilds, since)
    for hold, ticket, start in holds:
        env.measure(
            "turn hold",
            hold,
            bound,
            f"{ticket.request.describe()} on stream {ticket.stream}, turn from cycle {start}, accepted at cycle {ticket.accept_cycle}, "
            f"rebuilds {rebuilds.windows}",
        )
    across = [hold for hold, ticket, start in holds if rebuilds.left_out(start, ticket.accept_cycle)]
    dut._log.info("%d allocations timed, %d across a rebuild, longest hold %d and across %s, bound %d", len(holds), len(across), max(h for h, _, _ in holds), max(across, default=None), bound)
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_reinit_turn_among_free_flood(dut):
    """On a settled engine one stream presents an allocation that needs
    nothing but the stocked queues, every other stream presents FREEs that
    fail decoding back to back, and CTRL.REINIT is written a few cycles
    before or after the allocation rises. The allocation waits for nothing
    before the write and, on the fresh pool, nothing after the rebuild, so
    it must be accepted within 3 + (NUM_STREAMS - 1) counted cycles of
    taking the turn."""
    env = await Env.create(dut, seed=902, budget=80_000, name="reinit turn among free flood")
    build = env.build
    rng = random.Random(9021)
    rebuilds = Rebuilds(env, 9022)
    env.set_backpressure([1.0] * env.streams)
    bound = TURN_START_CYCLES + env.streams - 1

    def flood(stream: int) -> Request:
        if rng.random() < 0.5:
            return Request(Op.FREE, order=rng.randrange(build.max_order), page=build.num_pages + rng.randrange(1 << 16), gap=0)
        order = rng.randrange(1, build.max_order)
        return Request(Op.FREE, order=order, page=(rng.randrange(build.num_pages >> order) << order) + 1, gap=0)

    offsets = (-3, 0, 1, 2)
    rounds = 0
    spanned = 0
    freed_before = []
    for index, offset in enumerate(offsets * 2):
        owner = (index * 3) % env.streams
        await quiet_engine(env)
        model = env.model
        orders = [m for m in range(build.max_order) if model.capacity(m)]
        if not orders:
            env.fail("the fresh pool has no free block")
        order = rng.choice(orders)
        request = Request(Op.ALLOC, order=order) if index % 2 == 0 else Request(Op.BATCH, order=order, count=rng.randint(1, min(BATCH_MAX, model.capacity(order))))

        # Flood from ten cycles ahead, then the allocation and the write
        present = env.cycle + WRITE_LEAD + 8
        write = present + offset
        writer = rebuilds.start(write)
        while env.cycle < present - 11:
            await env.cycles(1)
        for stream in range(env.streams):
            if stream != owner:
                env.drivers[stream].source = flood
        while env.cycle < present - 1:
            await env.cycles(1)
        if env.cycle != present - 1:
            raise TestbenchError(f"the allocation meant for cycle {present} was asked for at cycle {env.cycle}")
        request.gap = 0
        ticket = env.send(request, owner)
        await writer
        rebuilds.written(write)
        what = f"{request.describe()} on stream {owner} presented at cycle {present}, REINIT written at cycle {write}"
        resume = await rebuilds.finish(write, what)
        while ticket.accept_cycle is None:
            await env.cycles(1)
        for stream in range(env.streams):
            env.drivers[stream].source = None
        await env.settle()
        if ticket.expected_status != Status.OK:
            env.fail(f"{what}: the model answers {ticket.expected_status.name}, so the allocation had nothing to take")
        frees = [t for t in env.scoreboard.history if t.request.op == Op.FREE and t.accept_cycle is not None and resume <= t.accept_cycle < ticket.accept_cycle]
        freed_before.append(len(frees))
        rounds += 1
        if ticket.accept_cycle > write:
            spanned += 1
        dut._log.info(
            "%s: accepted at cycle %d, acceptance resumed at cycle %d, %d FREEs accepted from then until the allocation",
            what,
            ticket.accept_cycle,
            resume,
            len(frees),
        )
    if not spanned:
        env.fail("no allocation waited across a rebuild, so the turn across a REINIT was not exercised")

    for hold, ticket, start in turn_holds(env, rebuilds, 0):
        env.measure(
            "turn hold",
            hold,
            bound,
            f"{ticket.request.describe()} on stream {ticket.stream}, turn from cycle {start}, accepted at cycle {ticket.accept_cycle}, "
            f"rebuilds {rebuilds.windows[-2:]}",
        )
    dut._log.info("%d rounds, %d across a rebuild, FREEs accepted after the rebuild before the allocation %s", rounds, spanned, freed_before)
    await env.free_all()
    await env.finish()


# Pages of one level-1 word at order 0. Over one free block per leaf word
# the walker brings about one block a cycle, and at 2^14 pages no FREE was
# held for more than 7 cycles (make -C dv test-mid), so only the level-1
# layout is run.
LEVEL1_WORD_PAGES = 64 * 64
SCATTER_WORDS = 256

# The first FREE rises once the ALLOCs have taken twice the queue, so that
# the walker is already behind them. FREEs follow one at a time, each rising
# a few cycles later in the ALLOCs' pattern than the one before, while more
# than twice the queue of ALLOCs is still to be accepted.
FREE_RISES_AFTER = 2 * QUEUE_DEPTH
SCATTER_WORDS_MIN = FREE_RISES_AFTER + 2 * QUEUE_DEPTH
ALLOCATING_STREAMS = 3
FREE_PHASES = 11

# Far enough back to see every request that still holds a slot
SLOT_LOOKBACK = 200


def _refill_starve_not_run(build) -> Optional[str]:
    if build.num_streams < 2:
        return "the FREE needs a stream of its own beside the allocating streams, and NUM_STREAMS is 1"
    if build.num_pages < SCATTER_WORDS_MIN * LEVEL1_WORD_PAGES:
        return (
            f"one free block in each of {SCATTER_WORDS_MIN} level-1 words needs {SCATTER_WORDS_MIN * LEVEL1_WORD_PAGES} pages, "
            f"and NUM_PAGES is {build.num_pages}"
        )
    return None


def scatter_words(env: Env, word: int, limit: int) -> list[int]:
    """First page of every word, up to the limit, whose top-order blocks are
    all in the initial pool. A word smaller than a top block is taken only
    with every other word of its block."""
    build = env.build
    top = build.max_order - 1
    size = 1 << top
    initial = {page for page, order in env.model.initial_blocks if order == top}
    bases = []
    for base in range(0, build.num_pages, word):
        block = base & ~(size - 1)
        if all(page in initial for page in range(block, block + max(word, size), size)):
            bases.append(base)
    per_block = max(1, size // word)
    return bases[: limit // per_block * per_block]


async def scatter_pool(env: Env, bases: list[int], word: int) -> None:
    """One free order-0 block at the start of every word given, and nothing
    else free. The next page stays live as its buddy, and the two after it
    are live order-0 blocks, so a FREE of either merges with nothing."""
    build = env.build
    model = env.model
    top = build.max_order - 1
    size = 1 << top
    span = min(word, size)

    # A pool of top blocks alone is taken apart as it is. Any other is
    # drained first, and the top blocks that hold the words are freed again.
    if any(order != top for _, order in model.initial_blocks):
        await drain_pool(env)
        blocks = sorted({page for base in bases for page in range(base & ~(size - 1), base + max(word, size), size)})
        for index, page in enumerate(blocks):
            env.send(Request(Op.FREE, order=top, page=page), index % env.streams)
        await env.settle()

    # Lowest-first allocation takes the words apart in order, because the
    # pieces left free rise in size with their address. The ALLOCs of one
    # word take one piece each, so they can go on every stream at once.
    others = list(range(1, env.streams))
    for base in bases:
        batch = env.send(Request(Op.BATCH, order=0, count=4, gap=0), 0)
        while batch.accept_cycle is None:
            await env.cycles(1)
        step = [Request(Op.ALLOC, order=order, gap=0) for order in range(2, span.bit_length() - 1)]
        rest = word // size - 1
        while rest > 0:
            step.append(Request(Op.BATCH, order=top, count=min(BATCH_MAX, rest), gap=0))
            rest -= BATCH_MAX
        tickets = [env.send(request, others[index % len(others)]) for index, request in enumerate(step)]
        while any(t.accept_cycle is None for t in tickets):
            await env.cycles(1)
    await drain_pool(env)
    for base in bases:
        if any(model.live.get(base + offset) != 0 for offset in range(4)):
            env.fail(f"pages {base} to {base + 3} are not four live order-0 blocks")

    for index, page in enumerate(bases):
        env.send(Request(Op.FREE, order=0, page=page), index % env.streams)
    await env.settle()
    counts = [model.free_count(order) for order in range(build.max_order)]
    if model.free_blocks(0) != bases or any(counts[1:]):
        env.fail(f"the scattered layout left free blocks {model.free_blocks(0)[:4]} at order 0 and counts {counts}")


def held_allocation_cycles(env: Env, tickets: list[Ticket], first: int, last: int) -> list[int]:
    """Cycles from first up to last in which nothing was accepted while one
    of the ALLOCs had been valid since the cycle before with a response slot
    to spare. A slot counts as busy one cycle longer than the interface
    says, so a counted cycle is never the stream's own slot limit."""
    history = [t for t in env.scoreboard.history if t.accept_cycle is not None and t.accept_cycle >= first - SLOT_LOOKBACK]
    accepted = {t.accept_cycle for t in history}
    slots = env.build.rsp_slots
    cycles = []
    for cycle in range(first, last):
        if cycle in accepted:
            continue
        for ticket in tickets:
            if ticket.present_cycle is None or not ticket.present_cycle < cycle < ticket.accept_cycle:
                continue
            if cycle in ticket.own_held_cycles:
                continue
            busy = sum(
                1
                for other in history
                if other.stream == ticket.stream and other.accept_cycle < cycle and (other.taken_cycle is None or other.taken_cycle >= cycle - 2)
            )
            if busy < slots:
                cycles.append(cycle)
                break
    return cycles


@tkv_test(not_run=_refill_starve_not_run)
async def test_free_held_behind_refilling_allocations(dut):
    """One free order-0 block in each of up to 256 level-1 words, and
    nothing else free. Streams 1 to 3 present ALLOCs of order 0 back to
    back with responses taken at once, so they outrun the walker and wait
    for it. Once they have taken twice the queue, stream
    0 presents FREEs of live order-0 blocks one at a time, each at another
    point of the ALLOCs' pattern. The latency of every FREE and the fairness
    of the ALLOCs are bounded. A FREE's wait at the port has no bound and is
    measured, with the ALLOCs accepted past it."""
    env = await Env.create(dut, seed=127, budget=20_000, name="free held behind refilling allocations")
    build = env.build
    model = env.model
    word = LEVEL1_WORD_PAGES

    # One free order-0 block per word
    bases = scatter_words(env, word, SCATTER_WORDS)
    if len(bases) < SCATTER_WORDS_MIN:
        env.fail(f"only {len(bases)} words of {word} pages lie in top blocks of the initial pool, {SCATTER_WORDS_MIN} needed")
    await scatter_pool(env, bases, word)
    holding = {page // word for page in model.free_blocks(0)}
    if len(holding) != len(bases):
        env.fail(f"{len(holding)} words of {word} pages hold a free order-0 block, {len(bases)} intended")
    await quiet_engine(env)
    await env.check_free_counts()

    # The ALLOCs back to back, then the FREEs among them
    allocating = list(range(1, min(env.streams, ALLOCATING_STREAMS + 1)))
    allocations = [env.send(Request(Op.ALLOC, order=0, gap=0), allocating[index % len(allocating)]) for index in range(len(bases))]
    while sum(t.accept_cycle is not None for t in allocations) < FREE_RISES_AFTER:
        await env.cycles(1)
    frees: list[Ticket] = []
    spare = [base + 2 for base in reversed(bases)]
    while spare and sum(t.accept_cycle is None for t in allocations) > 2 * QUEUE_DEPTH:
        if frees:
            await env.cycles(len(frees) * 3 % FREE_PHASES)
        frees.append(env.send(Request(Op.FREE, order=0, page=spare.pop(0), gap=0), 0))
        # The cycle watchdog fails the test if the FREE is never accepted
        while frees[-1].accept_cycle is None:
            await env.cycles(1)
    await env.settle()
    if not frees:
        env.fail("the ALLOCs were all accepted before a FREE could rise among them")
    for ticket in allocations + frees:
        env.expect(ticket, Status.OK)

    # The case was built
    first = frees[0]
    left = len(bases) - sum(t.accept_cycle < first.present_cycle for t in allocations)
    if left <= QUEUE_DEPTH:
        env.fail(f"the first FREE rose at cycle {first.present_cycle} with {left} free order-0 blocks left, so all of them could be queued")
    run_start = min(t.present_cycle for t in allocations)
    run_end = max(t.accept_cycle for t in allocations)
    held = held_allocation_cycles(env, allocations, run_start, run_end)
    if not [cycle for cycle in held if cycle < first.accept_cycle]:
        env.fail(
            f"the first FREE, presented at cycle {first.present_cycle}, was accepted at cycle {first.accept_cycle} "
            "before any ALLOC was held at the port with a response slot to spare"
        )

    # Figures
    bound = free_bound(build.max_order)
    rows = []
    for ticket in frees:
        past = [t for t in allocations if ticket.present_cycle <= t.accept_cycle < ticket.accept_cycle]
        waiting = [cycle for cycle in held if ticket.present_cycle <= cycle < ticket.accept_cycle]
        left = len(bases) + frees.index(ticket) - sum(t.accept_cycle < ticket.present_cycle for t in allocations)
        detail = (
            f"FREE order 0 page {ticket.request.page} on stream 0 over one free block in each of {len(bases)} words of {word} pages, "
            f"presented at cycle {ticket.present_cycle} with {left} free order-0 blocks, accepted at cycle {ticket.accept_cycle}"
        )
        env.measure("free port hold", ticket.port_hold, None, detail)
        env.measure("allocations past held free", len(past), None, detail)
        env.measure("free latency", ticket.latency, bound, detail)
        rows.append(f"{ticket.present_cycle}+{ticket.port_hold}/{len(past)}/{len(waiting)}/{ticket.latency}")
    dut._log.info(
        "%d ALLOCs of order 0 on streams %s accepted from cycle %d to %d at %.2f cycles each, %d cycles with an ALLOC held "
        "and nothing accepted, fairness worst %s",
        len(allocations),
        allocating,
        min(t.accept_cycle for t in allocations),
        run_end,
        env.throughput(allocations),
        len(held),
        env.fairness_worst[0] if env.fairness_worst else None,
    )
    dut._log.info(
        "%d FREEs as first valid cycle + port hold / ALLOCs accepted meanwhile / held ALLOC cycles meanwhile / latency "
        "against %d: %s",
        len(frees),
        bound,
        " ".join(rows),
    )
    await env.finish()
