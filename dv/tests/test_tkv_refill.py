"""Refill of a free map for a held allocation while frees accepted before the hold probe it."""

from __future__ import annotations

from typing import Optional

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import tkv_cover
from tkv_env import BATCH_MAX, Env, Request, Ticket, tkv_test
from tkv_helpers import make_region
from tkv_model import Op, Status
from tkv_targets import leaf_word_refill, turn_hold_bound
from tkv_traffic import drain_pool, leaf_word_pool


class StarveWatch:
    """Reads the issue unit's count of early reads that probe a map the
    turn owner waits for, and its walker bubble. This is a cover only, and
    no expected value or check is taken from it."""

    def __init__(self, dut):
        self.dut = dut
        self.most = 0
        self.bubbles = 0
        # Changes of the orders that the turn owner waits for, as hex masks
        self.waits: list[str] = []
        self.task = cocotb.start_soon(self.run())

    async def run(self) -> None:
        issue = self.dut.u_issue
        previous = 0
        while True:
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()
            starve = int(issue.starve_r.value)
            bubble = int(issue.bubble_r.value)
            hungry = int(issue.hungry_r.value)
            self.most = max(self.most, starve)
            if not self.waits or self.waits[-1] != f"{hungry:x}":
                self.waits.append(f"{hungry:x}")
            if bubble and not previous:
                self.bubbles += 1
                tkv_cover.hit("walker.bubble")
            previous = bubble


def _early_frees_not_run(build) -> Optional[str]:
    half = build.num_pages // 2
    if build.num_streams < 2:
        return "frees on other streams need two streams or more"
    if any(count and half < base + count and base < build.num_pages for base, count in build.reserved):
        return "the upper half of the pool, where its frees lie, holds reserved pages"
    return None


@tkv_test(not_run=_early_frees_not_run)
async def test_refill_behind_early_frees(dut):
    """Two batches of 16 at order 0 on stream 0, the second of which needs a
    refill from one free page per leaf word, while the other streams free
    order-0 blocks with live buddies in every cycle. The batches are
    presented at six offsets into the run of frees. The frees accepted
    before the hold probe the map that the second batch waits for. The wait
    must stay within H, and every response must match the model."""
    env = await Env.create(dut, seed=91, budget=200_000, name="refill behind early frees")
    build = env.build
    half = build.num_pages // 2
    watch = StarveWatch(dut)

    # Order-0 blocks to free in the upper half, one free page per leaf word below it
    await drain_pool(env)
    await make_region(env, half, half, 0)
    scattered = await leaf_word_pool(env, half)
    if len(scattered) < 2 * BATCH_MAX:
        env.fail(f"only {len(scattered)} leaf words below page {half} could be given a free page")
    spare = list(range(half, build.num_pages, 2))
    bound = turn_hold_bound(env.streams, build.max_order, [leaf_word_refill(build.num_pages)], table=True)

    for offset in range(6):
        state = {"stop": False}

        def source(stream: int, state=state) -> Optional[Request]:
            if state["stop"] or not spare:
                env.drivers[stream].source = None
                return None
            return Request(Op.FREE, order=0, page=spare.pop(0), gap=0)

        for stream in range(1, env.streams):
            env.drivers[stream].source = source
        batches = [
            env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=offset), 0),
            env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0),
        ]
        while batches[-1].accept_cycle is None:
            await env.cycles(1)
        state["stop"] = True
        await env.settle()
        if not spare:
            env.fail("the frees ran out before the second batch was accepted")

        held = batches[-1]
        frees = [t for t in env.scoreboard.history if t.request.op == Op.FREE and t.stream != 0 and t.accept_cycle is not None]
        frees = [t for t in frees if batches[0].present_cycle <= t.accept_cycle <= held.accept_cycle]
        for ticket in batches + frees:
            env.expect(ticket, Status.OK)
        env.measure_turn_holds(batches, bound, f"offset {offset}")
        dut._log.info(
            "offset %d: second batch held %d cycles at the port, %d frees accepted around the hold, answered after %d cycles",
            offset,
            held.port_hold,
            len(frees),
            held.latency,
        )

        # The batches' blocks go back, so every offset starts from the same layout
        pages = [page for ticket in batches for page in ticket.pages]
        if sorted(pages) != scattered[: 2 * BATCH_MAX]:
            env.fail(f"the batches returned {sorted(pages)[:4]}, expected the lowest leaf-word pages {scattered[:4]}")
        for index, page in enumerate(pages):
            env.send(Request(Op.FREE, order=0, page=page), index % env.streams)
        await env.settle()
        await env.wait_idle()

    dut._log.info(
        "early reads of frees that probe a map the turn owner waits for: count peaked at %d of 4, %d walker bubbles started",
        watch.most,
        watch.bubbles,
    )
    await env.check_free_counts()
    await env.finish()


def _wait_grows_not_run(build) -> Optional[str]:
    if build.num_streams < 4 or build.max_order != 4 or build.num_pages != 1 << 12:
        return "the layout is drawn for 4,096 pages, MAX_ORDER 4 and four streams or more"
    return None


@tkv_test(not_run=_wait_grows_not_run)
async def test_refill_wait_grows(dut):
    """A batch of 16 at order 0 held for a refill there, while frees of the
    buddies of queued order-1 blocks and then of queued order-2 blocks take
    those queues apart, so the orders that the batch waits at can grow
    during one hold. Each order that joins the wait lets the frees accepted
    before it joined probe it. The wait must stay within H, and every
    response must match the model."""
    env = await Env.create(dut, seed=97, budget=200_000, name="refill wait grows")
    build = env.build
    watch = StarveWatch(dut)

    # 32 free blocks at orders 1 and 2, each with a live buddy, and one free
    # order-0 page in each of the 32 leaf words below them
    await drain_pool(env)
    second, first = 2048, 2560
    await make_region(env, second, 512, 2)
    await make_region(env, first, 256, 1)
    await leaf_word_pool(env, 2048)
    layout = [(1, first + 8 * i + 2) for i in range(32)] + [(2, second + 16 * i + 4) for i in range(32)]
    for index, (order, page) in enumerate(layout):
        env.send(Request(Op.FREE, order=order, page=page), index % env.streams)
    await env.settle()
    await env.wait_idle()

    # Buddies of the 16 queued blocks of each order. Streams 1 to 3 free at
    # order 1, and the others start at order 2 once five order-1 frees went.
    stages = [[(1, first + 8 * i) for i in range(8)], [(2, second + 16 * i) for i in range(16)]]
    lanes = {stream: (0 if stream <= 3 else 1) for stream in range(1, env.streams)}

    def source(stream: int) -> Optional[Request]:
        stage = stages[lanes[stream]]
        if lanes[stream] == 1 and len(stages[0]) > 3:
            return None
        if not stage:
            env.drivers[stream].source = None
            return None
        order, page = stage.pop(0)
        return Request(Op.FREE, order=order, page=page, gap=0)

    first_batch = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
    held = env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 0)
    while first_batch.accept_cycle is None:
        await env.cycles(1)
    watch.waits = []
    for stream in range(1, env.streams):
        env.drivers[stream].source = source
    await env.settle()

    tickets = [t for t in env.scoreboard.history if t.accept_cycle is not None and t.sequence >= first_batch.sequence]
    for ticket in tickets:
        env.expect(ticket, Status.OK)
    # Which orders the batch waits at is not seen from the ports, so H counts every order from 0 up
    refills = [leaf_word_refill(build.num_pages)] * build.max_order
    bound = turn_hold_bound(env.streams, build.max_order, refills, table=True)
    env.measure_turn_holds([first_batch, held], bound, "wait that grows over orders")
    dut._log.info(
        "second batch held %d cycles at the port, answered after %d cycles; orders the turn owner waited at, as "
        "masks: %s; early reads of frees that probe a map the turn owner waits for: count peaked at %d of 4, "
        "%d walker bubbles started",
        held.port_hold,
        held.latency,
        " ".join(watch.waits),
        watch.most,
        watch.bubbles,
    )
    await env.check_free_counts()
    await env.finish()
