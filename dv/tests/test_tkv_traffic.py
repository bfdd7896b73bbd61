"""Random mixed traffic and sustained load on every stream."""

from __future__ import annotations

from tkv_env import BATCH_MAX, Env, Request, Ticket, tkv_test
from tkv_helpers import BACKPRESSURE, lane, make_region, run_traffic, summary
from tkv_model import Op, Status
from tkv_targets import ALLOC_BOUND, CYCLES_PER_REQUEST_BOUND, free_bound
from tkv_traffic import RandomTraffic, drain_pool, top_blocks


@tkv_test()
async def test_random_mixed(dut):
    env = await Env.create(dut, seed=41, budget=40 * 1000 + 60 * 1500, name="random mixed")
    ops = env.build.random_ops

    # Back to back with no backpressure, for the throughput figure
    env.set_gaps(0, 0)
    env.set_backpressure([1.0] * env.streams)
    await run_traffic(env, ops // 3, seed=411)
    accepted = [t for t in env.scoreboard.history if t.accept_cycle is not None]
    rate = env.throughput(accepted)
    dut._log.info("back-to-back phase: %.2f cycles per accepted request", rate)
    env.measure("cycles per request", rate, CYCLES_PER_REQUEST_BOUND, f"back-to-back phase, {len(accepted)} requests")
    await env.check_free_counts()

    # Random gaps and response backpressure
    env.set_gaps(0, 4)
    env.set_backpressure(BACKPRESSURE[: env.streams])
    start = len(env.scoreboard.history)
    await run_traffic(env, ops - ops // 3, seed=412)
    phase = env.scoreboard.history[start:]
    # Gaps and backpressure put this phase outside the throughput target, so it is only logged
    dut._log.info("random phase: %.2f cycles per accepted request", env.throughput(phase))
    statuses = {}
    for ticket in env.scoreboard.history:
        statuses[ticket.kind()] = statuses.get(ticket.kind(), 0) + 1
    dut._log.info("responses by kind: %s", statuses)
    await env.check_free_counts()

    env.set_backpressure([1.0] * env.streams)
    await env.free_all()
    await env.finish()


def largest_region(env: Env, most: int, least: int, avoid: tuple[tuple[int, int], ...] = ()) -> tuple[int, int]:
    """Base and size of the largest unreserved aligned run from most pages
    down to least pages, clear of the avoided runs."""
    model = env.model
    size = most
    while size >= least:
        for base in range(0, env.build.num_pages - size + 1, size):
            if any(base < start + length and start < base + size for start, length in avoid):
                continue
            if not any(model.is_reserved(p) for p in range(base, base + size)):
                return base, size
        size //= 2
    env.fail(f"no unreserved aligned run of {least} pages")
    return -1, 0


@tkv_test()
async def test_frees_distinct_words_with_allocs(dut):
    """Frees from every stream back to back, one per word of one order's
    bitmap, with allocations of another order in between."""
    env = await Env.create(dut, seed=71, budget=600_000, name="frees in distinct words with allocations")
    top = env.build.max_order - 1
    env.set_gaps(0, 0)

    for free_order, alloc_order in ((0, 2), (1, 0)):
        await drain_pool(env)
        word = 64 << free_order
        base, span = largest_region(env, 16 * word, word)
        words = span // word
        spare_size = max(256, 1 << top)
        spare, _ = largest_region(env, spare_size, spare_size, avoid=((base, span),))

        # Blocks to free, one per bitmap word, each with a live buddy
        await make_region(env, base, span, free_order)
        frees = [base + w * word + (1 << free_order) for w in range(words)]

        # Free blocks of the allocation order that do not merge
        await make_region(env, spare, spare_size, alloc_order)
        reservoir = [spare + (2 * i + 1 << alloc_order) for i in range(spare_size >> (alloc_order + 1))]
        for index, page in enumerate(reservoir):
            env.send(Request(Op.FREE, order=alloc_order, page=page), lane(env, index))
        await env.settle()

        tickets = []
        for index, page in enumerate(frees):
            tickets.append(env.send(Request(Op.FREE, order=free_order, page=page), lane(env, len(tickets))))
            if index % 2 == 1:
                tickets.append(env.send(Request(Op.ALLOC, order=alloc_order), lane(env, len(tickets))))
        await env.settle()
        allocs = [t for t in tickets if t.request.op == Op.ALLOC]
        for ticket in tickets:
            env.expect(ticket, Status.OK)
        dut._log.info(
            "%d frees of order %d in %d words with %d order-%d allocations: alloc latencies %s",
            len(frees),
            free_order,
            words,
            len(allocs),
            alloc_order,
            [t.latency for t in allocs],
        )
        await env.check_free_counts()
        await env.restart()
    await env.finish()


@tkv_test()
async def test_whole_pool_top_order(dut):
    """Every top-order block allocated in batches, NO_SPACE at every order,
    then everything freed back to the initial pool."""
    env = await Env.create(dut, seed=72, budget=400_000, name="whole pool at the top order")
    build = env.build
    top = build.max_order - 1
    blocks = env.model.free_count(top)

    tickets = []
    remaining = blocks
    while remaining:
        count = min(BATCH_MAX, remaining)
        tickets.append(env.send(Request(Op.BATCH, order=top, count=count), lane(env, len(tickets))))
        remaining -= count
    await env.settle()
    for ticket in tickets:
        env.expect(ticket, Status.OK)
    if len(top_blocks(env)) != blocks or env.model.free_count(top):
        env.fail(f"{len(top_blocks(env))} of {blocks} top-order blocks are live")
    dut._log.info("%d blocks of order %d allocated in %d batches", blocks, top, len(tickets))
    await drain_pool(env)

    refused = []
    for order in range(build.max_order):
        for request in (Request(Op.ALLOC, order=order), Request(Op.BATCH, order=order, count=1), Request(Op.BATCH, order=order, count=BATCH_MAX)):
            refused.append(env.send(request, lane(env, len(refused))))
    await env.settle()
    for ticket in refused:
        env.expect(ticket, Status.NO_SPACE, [])
    await env.check_free_counts()

    await env.free_all()
    await env.finish()


@tkv_test()
async def test_lone_stream_back_to_back(dut):
    """One stream requesting alone with responses taken at once."""
    env = await Env.create(dut, seed=73, budget=200_000, name="lone stream back to back")
    build = env.build
    slots = build.rsp_slots

    for name in ("allocations", "allocate and free"):
        start = len(env.scoreboard.history)
        if name == "allocations":
            for _ in range(64):
                env.send(Request(Op.ALLOC, order=0, gap=0), 0)
        else:
            # Each free names the page that the model gave its allocation
            state = {"issued": 0, "last": None}

            def source(stream: int, state=state, start=start):
                if state["issued"] >= 96:
                    env.drivers[stream].source = None
                    return None
                request = Request(Op.ALLOC, order=0, gap=0)
                previous = state["last"]
                if previous is not None and previous.op == Op.ALLOC:
                    ticket = next(t for t in reversed(env.scoreboard.history[start:]) if t.request is previous)
                    if ticket.expected_status == Status.OK:
                        request = Request(Op.FREE, order=0, page=ticket.expected_pages[0], gap=0)
                state["last"] = request
                state["issued"] += 1
                return request

            env.drivers[0].source = source
        await env.settle()
        tickets = env.scoreboard.history[start:]
        cycles = [t.accept_cycle for t in tickets]
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        rate = (cycles[-1] - cycles[0]) / (len(cycles) - 1)
        dut._log.info("%s on stream 0 alone: %.2f cycles per request, first gaps %s", name, rate, gaps[:8])

        # From idle the first RSP_SLOTS requests are never held for slots.
        # A lone stream loses its ready after an acceptance unless every
        # order's queue is stocked, so each may still come one cycle late.
        if name == "allocations" and any(gap > 2 for gap in gaps[: slots - 1]):
            env.fail(f"the first {slots} requests of an idle stream were accepted {gaps[: slots - 1]} cycles apart")
        if env.streams == 1:
            env.measure("cycles per request", rate, CYCLES_PER_REQUEST_BOUND, f"{name}, {len(tickets)} requests")
        await env.free_all()
    await env.finish()


@tkv_test()
async def test_batch_heavy_throughput(dut):
    """Sustained traffic where most allocations are batches."""
    env = await Env.create(dut, seed=74, budget=200_000, name="batch heavy throughput")
    env.set_gaps(0, 0)
    env.set_backpressure([1.0] * env.streams)
    start = len(env.scoreboard.history)
    traffic = RandomTraffic(env, env.build.random_ops // 2, seed=741, error_rate=0.0, batch_rate=0.6)
    traffic.start()
    await env.settle()
    traffic.stop()
    tickets = env.scoreboard.history[start:]
    rate = env.throughput(tickets)
    batches = sum(t.request.op == Op.BATCH for t in tickets)
    dut._log.info("%d requests, %d of them batches: %.2f cycles per accepted request", len(tickets), batches, rate)
    env.measure("cycles per request", rate, CYCLES_PER_REQUEST_BOUND, f"{len(tickets)} requests, {batches} batches")
    await env.check_free_counts()
    await env.free_all()
    await env.finish()


class Alternator:
    """Each stream allocates one block, frees it, and starts again. The free is
    issued as soon as its allocation is accepted, with the page that the model
    predicts, so the stream never waits for the response."""

    def __init__(self, env: Env, order: int, ops: int):
        self.env = env
        self.order = order
        self.ops = ops
        self.issued = 0
        self.last: list[Request | None] = [None] * env.streams

    def start(self) -> None:
        for driver in self.env.drivers:
            driver.source = self.source

    def accepted_ticket(self, request: Request) -> Ticket:
        for ticket in reversed(self.env.scoreboard.history):
            if ticket.request is request:
                return ticket
        self.env.fail(f"{request.describe()} was handed to the driver and never accepted")

    def source(self, stream: int) -> Request | None:
        if self.issued >= self.ops:
            self.env.drivers[stream].source = None
            return None
        request = Request(Op.ALLOC, order=self.order, gap=0)
        previous = self.last[stream]
        if previous is not None and previous.op == Op.ALLOC:
            ticket = self.accepted_ticket(previous)
            if ticket.expected_status == Status.OK:
                request = Request(Op.FREE, order=self.order, page=ticket.expected_pages[0], gap=0)
        self.last[stream] = request
        self.issued += 1
        return request


@tkv_test()
async def test_alternating_alloc_free(dut):
    """Allocate and free at one order on every stream, with the accepted rate measured."""
    env = await Env.create(dut, seed=55, budget=200_000, name="alternating alloc and free")
    top = env.build.max_order - 1
    ops = 60 * env.streams + 60
    rates = {}

    for order in sorted({0, top // 2, top}):
        start = len(env.scoreboard.history)
        alternator = Alternator(env, order, ops)
        alternator.start()
        await env.settle()
        tickets = env.scoreboard.history[start:]
        for ticket in tickets:
            if ticket.status != Status.OK:
                env.fail(f"{ticket.request.describe()} returned {ticket.status} in the alternating run")
        cycles = tickets[-1].accept_cycle - tickets[0].accept_cycle
        rate = (len(tickets) - 1) / cycles if cycles else 0.0
        rates[order] = rate
        env.measure("accepted per cycle", rate, 1 / CYCLES_PER_REQUEST_BOUND, f"order {order}, {len(tickets)} requests over {cycles} cycles")
        frees = [t.latency for t in tickets if t.request.op == Op.FREE]
        allocs = [t.latency for t in tickets if t.request.op == Op.ALLOC]
        dut._log.info(
            "alternating at order %d on %d streams: %d requests accepted over %d cycles, %.3f per cycle (target %.1f)",
            order,
            env.streams,
            len(tickets),
            cycles,
            rate,
            1 / CYCLES_PER_REQUEST_BOUND,
        )
        dut._log.info("  alloc latency %s, target %d", summary(allocs), ALLOC_BOUND)
        dut._log.info("  free latency %s, target %d", summary(frees), free_bound(env.build.max_order))
        await env.check_free_counts()
        await env.free_all()

    dut._log.info("accepted requests per cycle by order: %s", {k: round(v, 3) for k, v in rates.items()})
    await env.finish()
