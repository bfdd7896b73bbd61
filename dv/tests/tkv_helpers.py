"""Shared pieces of the top-level test modules."""

from __future__ import annotations

import copy
from typing import Optional

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tkv_env import BATCH_MAX, Env, Request, TestbenchError, Ticket
from tkv_model import BuddyModel, Op, Status
from tkv_traffic import RandomTraffic, drain_pool, top_blocks


def lane(env: Env, index: int) -> int:
    return index % env.streams


def timeline(tickets: list[Ticket]) -> str:
    """Tickets in acceptance order, each with its answer and latency."""
    parts = []
    for ticket in sorted(tickets, key=lambda t: t.sequence):
        name = Status(ticket.status).name if ticket.status in Status._value2member_map_ else str(ticket.status)
        expected = ticket.expected_status.name if ticket.expected_status is not None else "nothing"
        parts.append(
            f"{ticket.request.describe()} on stream {ticket.stream} accepted at {ticket.accept_cycle}, "
            f"{name} (expected {expected}) after {ticket.latency} cycles"
        )
    return "; ".join(parts)


def other_stream(env: Env, stream: int) -> int:
    return (stream + 1) % env.streams


async def race(env: Env, first: Request, second: Request, offset: int, stream: int = 0) -> tuple[Ticket, Ticket]:
    """Present two requests on two streams, the second one offset cycles
    later (earlier when negative). With one stream they go back to back."""
    await env.settle()
    partner = other_stream(env, stream)
    if partner == stream:
        if offset < 0:
            later = env.send(Request(second.op, second.order, second.count, second.page, gap=0), stream)
            earlier = env.send(Request(first.op, first.order, first.count, first.page, gap=0), stream)
            await env.settle()
            return earlier, later
        one = env.send(Request(first.op, first.order, first.count, first.page, gap=0), stream)
        two = env.send(Request(second.op, second.order, second.count, second.page, gap=0), stream)
        await env.settle()
        return one, two
    one = env.send(Request(first.op, first.order, first.count, first.page, gap=max(0, -offset)), stream)
    two = env.send(Request(second.op, second.order, second.count, second.page, gap=max(0, offset)), partner)
    await env.settle()
    return one, two


def first_of(one: Ticket, two: Ticket) -> Ticket:
    return one if one.sequence < two.sequence else two


def first_of_all(tickets: list[Ticket]) -> Ticket:
    return min(tickets, key=lambda t: t.sequence)


async def make_live(env: Env, page: int, order: int) -> None:
    """On a drained pool, make the block of the order at page live, by
    freeing the live block around it or the live pieces inside it and
    allocating again. Nothing else changes state."""
    model = env.model
    build = env.build
    if any(model.free_count(m) for m in range(build.max_order)):
        env.fail("make_live needs a drained pool")
    if model.live.get(page) == order:
        return
    for level in range(order + 1, build.max_order):
        base = page & ~((1 << level) - 1)
        if model.live.get(base) == level:
            env.expect(await env.do(Request(Op.FREE, order=level, page=base)), Status.OK)
            remaining = 1 << (level - order)
            tickets = []
            while remaining:
                count = min(BATCH_MAX, remaining)
                tickets.append(env.send(Request(Op.BATCH, order=order, count=count), 0))
                remaining -= count
            await env.settle()
            pages = [p for t in sorted(tickets, key=lambda t: t.sequence) for p in t.pages]
            if pages != [base + (i << order) for i in range(1 << (level - order))]:
                env.fail(f"re-allocating the order-{level} block at {base} as order {order} gave {pages[:4]}")
            return
    pieces = [(p, o) for p, o in model.live.items() if page <= p < page + (1 << order)]
    if not pieces or sum(1 << o for _, o in pieces) != 1 << order:
        env.fail(f"pages {page} to {page + (1 << order) - 1} are not all live, so order {order} cannot be built there")
    for index, (p, o) in enumerate(pieces):
        env.send(Request(Op.FREE, order=o, page=p), index % env.streams)
    await env.settle()
    env.expect(await env.do(Request(Op.ALLOC, order=order)), Status.OK, [page])


async def make_region(env: Env, base: int, pages: int, order: int) -> None:
    """On a drained pool, every block of the order from base for pages pages live."""
    for page in range(base, base + pages, 1 << order):
        await make_live(env, page, order)


def usable_region(env: Env, pages: int, avoid: tuple[int, ...] = ()) -> int:
    """Lowest base, aligned to pages, of a run of pages that are all unreserved
    and outside the runs that start at the avoided bases."""
    model = env.model
    for base in range(0, env.build.num_pages - pages + 1, pages):
        if any(base < a + pages and a < base + pages for a in avoid):
            continue
        if not any(model.is_reserved(p) for p in range(base, base + pages)):
            return base
    env.fail(f"no unreserved run of {pages} pages")
    return -1


def stagger(env: Env, index: int) -> int:
    """Presentation gap that lines requests on separate streams up one cycle
    apart. On one stream the queue does that already."""
    return index if env.streams > 1 else 0


def clone(env: Env) -> BuddyModel:
    return copy.deepcopy(env.model)


def free_state(model: BuddyModel) -> list[list[int]]:
    return [model.free_blocks(order) for order in range(model.max_order)]


def summary(values: list[int]) -> str:
    if not values:
        return "none"
    return f"{len(values)} responses, mean {sum(values) / len(values):.1f}, max {max(values)} cycles"


async def take_blocks(env: Env, order: int, count: int) -> list[int]:
    """On a drained pool, free enough top blocks and allocate count blocks of
    the order from them, lowest first. The pool is drained again afterwards."""
    top = env.build.max_order - 1
    per_block = 1 << (top - order)
    needed = -(-count // per_block)
    tops = top_blocks(env)[:needed]
    if len(tops) < needed:
        env.fail(f"only {len(tops)} live top-order blocks, {needed} needed for {count} order-{order} blocks")
    for index, page in enumerate(tops):
        env.send(Request(Op.FREE, order=top, page=page), lane(env, index))
    await env.settle()
    tickets = []
    remaining = count
    while remaining:
        size = min(BATCH_MAX, remaining)
        tickets.append(env.send(Request(Op.BATCH, order=order, count=size), 0))
        remaining -= size
    await env.settle()
    pages = []
    for ticket in sorted(tickets, key=lambda t: t.sequence):
        env.expect(ticket, Status.OK)
        pages.extend(ticket.pages)
    await drain_pool(env)
    return pages


async def free_with_live_buddy(env: Env, pages: list[int], order: int, wanted: int) -> list[int]:
    """Free wanted blocks of the order whose buddies stay live, so nothing merges."""
    chosen = []
    for page in pages:
        if len(chosen) < wanted and env.model.live.get(page) == order and env.model.live.get(page ^ (1 << order)) == order:
            if page ^ (1 << order) not in chosen:
                chosen.append(page)
    if len(chosen) < wanted:
        env.fail(f"only {len(chosen)} order-{order} blocks with a live buddy, {wanted} wanted")
    for index, page in enumerate(chosen):
        env.send(Request(Op.FREE, order=order, page=page), lane(env, index))
    await env.settle()
    for page in chosen:
        if page not in env.model.free_blocks(order):
            env.fail(f"freeing order-{order} block {page} with a live buddy did not leave it free at order {order}")
    return chosen


async def live_buddies(env: Env, order: int) -> tuple[int, int]:
    """On a drained pool, two live buddies of the order taken from one top block."""
    top = env.build.max_order - 1
    if order == top:
        blocks = top_blocks(env)
        if len(blocks) < 2:
            env.fail("fewer than two live top-order blocks")
        return blocks[0], blocks[1]
    low, high = await take_blocks(env, order, 2)
    if high != low ^ (1 << order):
        env.fail(f"order-{order} blocks {low} and {high} from one top block are not buddies")
    return low, high


async def reset_pool(env: Env) -> None:
    await env.free_all()
    await drain_pool(env)


BACKPRESSURE = [1.0, 0.8, 0.5, 1.0, 0.25, 0.9, 0.6, 0.7]


async def run_traffic(env: Env, ops: int, seed: int) -> RandomTraffic:
    traffic = RandomTraffic(env, ops, seed)
    traffic.start()
    await env.settle()
    traffic.stop()
    return traffic


def ordered(tickets: list[Ticket]) -> list[Ticket]:
    return sorted(tickets, key=lambda t: t.sequence)


async def free_blocks(env: Env, pages: list[int], order: int) -> None:
    for index, page in enumerate(pages):
        env.send(Request(Op.FREE, order=order, page=page), index % env.streams)
    await env.settle()
    for page in pages:
        if page not in env.model.free_blocks(order):
            env.fail(f"order-{order} block {page} is not free at its own order after its free")


# The ports gate o_req_ready and o_rsp_valid with the registered reset, so
# both read low from the cycle after the first edge with i_rst_n low
RESET_QUIET_AFTER = 1


RESET_LENGTHS = (1, 2, 3)


QUEUE_DEPTH = 16

# Writes land in the middle of the low phase, after the environment has
# driven and checked the cycle and before the rising edge that closes it
MID_CYCLE_PS = 250

KINDS = ("alloc", "free", "batch", "reserved")


class PortWatch:
    """o_req_ready and o_rsp_valid in every cycle, after the inputs of the cycle are driven."""

    def __init__(self, env: Env):
        self.env = env
        self.ready: dict[int, Optional[int]] = {}
        self.valid: dict[int, Optional[int]] = {}
        self._task = cocotb.start_soon(self._sample())

    async def _sample(self) -> None:
        dut = self.env.dut
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            cycle = self.env.cycle
            ready, valid = dut.o_req_ready.value, dut.o_rsp_valid.value
            self.ready[cycle] = int(ready) if ready.is_resolvable else None
            self.valid[cycle] = int(valid) if valid.is_resolvable else None

    def quiet(self, first: int, last: int, what: str) -> None:
        for cycle in range(first, last + 1):
            if cycle not in self.ready:
                self.env.fail(f"{what}: the ports were not sampled in cycle {cycle}")
            ready, valid = self.ready[cycle], self.valid[cycle]
            if ready != 0 or valid != 0:
                self.env.fail(
                    f"{what}: o_req_ready {ready} and o_rsp_valid {valid} in cycle {cycle}, "
                    f"where both must be low from cycle {first} to cycle {last}"
                )

    def ready_low(self, first: int, last: int, what: str) -> None:
        for cycle in range(first, last + 1):
            ready = self.ready.get(cycle, -1)
            if ready != 0:
                self.env.fail(f"{what}: o_req_ready {ready} in cycle {cycle}, where it must be low from cycle {first} to cycle {last}")


async def mid_cycle(env: Env) -> None:
    await FallingEdge(env.dut.i_clk)
    await Timer(MID_CYCLE_PS, "ps")
    env.raise_error()


def pull_reset(env: Env, cycles: int) -> int:
    """Drive i_rst_n low in the middle of the current cycle, so that the
    edge closing it and the next cycles - 1 edges see it low. The
    environment takes over from the next falling edge. Returns the cycle."""
    env.reset_done.clear()
    env.budget += env.init_budget()
    env.reset_cycles = cycles
    env._apply_reset()
    return env.cycle


async def follow_reset(env: Env, watch: PortWatch, reset_cycle: int, what: str) -> None:
    """After a pulled reset, present a request on every stream through the
    initialization and check that the ports stay quiet until it ends."""
    await env.reset_done.wait()
    env.raise_error()
    waiting = [env.send(Request(Op.ALLOC, order=0, gap=0), stream) for stream in range(env.streams)]
    await env.wait_init()
    last_busy = env.init_last_busy
    if last_busy is None:
        env.fail(f"{what}: no STATUS read saw INIT_BUSY 1 after the reset")
    watch.quiet(reset_cycle + RESET_QUIET_AFTER, last_busy, what)
    await env.settle()
    for ticket in waiting:
        if ticket.accept_cycle <= last_busy:
            env.fail(f"{what}: {ticket.request.describe()} accepted at cycle {ticket.accept_cycle}, STATUS.INIT_BUSY read 1 for cycle {last_busy}")
        env.expect(ticket, Status.OK)


async def check_fresh_pool(env: Env, seed: int, ops: int) -> None:
    """Random traffic on a pool that must be exactly the initial one, then everything back."""
    await env.free_all()
    traffic = RandomTraffic(env, ops, seed)
    traffic.start()
    await env.settle()
    traffic.stop()
    await env.free_all()


async def present_at(env: Env, request: Request, stream: int, cycle: int) -> Ticket:
    """Present a request first in the given cycle."""
    while env.cycle < cycle - 1:
        await RisingEdge(env.dut.i_clk)
        env.raise_error()
    if env.cycle != cycle - 1:
        raise TestbenchError(f"a request for cycle {cycle} was asked for at cycle {env.cycle}")
    request.gap = 0
    return env.send(request, stream)


async def quiet_engine(env: Env) -> None:
    await env.settle()
    await env.wait_idle()
    await env.cycles(64)


async def prepare(env: Env, kind: str) -> Request:
    """State for a lone request of the kind, and the request."""
    if kind == "alloc":
        return Request(Op.ALLOC, order=0)
    if kind == "batch":
        return Request(Op.BATCH, order=0, count=BATCH_MAX)
    if kind == "reserved":
        return Request(3, order=0)
    # A block whose buddy is free, so the free merges. Blocks next to a
    # reserved page have no free buddy and are skipped.
    for _ in range(8):
        ticket = await env.do(Request(Op.ALLOC, order=0))
        env.expect(ticket, Status.OK)
        page = ticket.pages[0]
        if page ^ 1 in env.model.free_blocks(0):
            return Request(Op.FREE, order=0, page=page)
    env.fail("eight order-0 allocations found no block with a free buddy")
    return Request(Op.FREE)


def copy_request(request: Request) -> Request:
    return Request(request.op, request.order, request.count, request.page)
