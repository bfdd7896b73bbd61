"""Stimulus for the top-level tests: random traffic and pool shaping."""

from __future__ import annotations

import random
from collections import deque
from typing import Optional

from tkv_env import BATCH_MAX, Env, Request, Ticket
from tkv_model import Op, Status


def order_weights(max_order: int) -> list[float]:
    """Weights of the orders of random requests. Small orders are the
    common case, so the weights fall off with order."""
    return [2.0 ** -(0.6 * order) for order in range(max_order)]


class RandomTraffic:
    """Mixed requests on every stream, freeing blocks that earlier responses returned."""

    def __init__(self, env: Env, ops: int, seed: int, error_rate: float = 0.04, batch_rate: float = 0.15):
        self.env = env
        self.ops = ops
        self.rng = random.Random(seed)
        self.error_rate = error_rate
        self.batch_rate = batch_rate
        self.issued = 0
        self.owned: list[tuple[int, int]] = []
        self.freed: deque[tuple[int, int]] = deque(maxlen=32)
        build = env.build
        self.pool_pages = build.num_pages
        self.live_pages = 0
        self.order_weights = order_weights(build.max_order)
        env.listeners.append(self.on_response)

    def start(self) -> None:
        for driver in self.env.drivers:
            driver.source = self.source

    def stop(self) -> None:
        for driver in self.env.drivers:
            driver.source = None
        if self.on_response in self.env.listeners:
            self.env.listeners.remove(self.on_response)

    def on_response(self, ticket: Ticket) -> None:
        if ticket.status != Status.OK or ticket.request.op == Op.FREE:
            return
        for page in ticket.pages:
            self.owned.append((page, ticket.request.order))
            self.live_pages += 1 << ticket.request.order

    def pick_order(self) -> int:
        return self.rng.choices(range(len(self.order_weights)), self.order_weights)[0]

    def source(self, stream: int) -> Optional[Request]:
        if self.issued >= self.ops:
            self.env.drivers[stream].source = None
            return None
        self.issued += 1
        return self.next_request()

    def next_request(self) -> Request:
        rng = self.rng
        if rng.random() < self.error_rate:
            return self.bad_request()

        # Fill the pool, then hover near exhaustion (reached on small pools only)
        fill = self.live_pages / self.pool_pages
        free_rate = 0.2 if fill < 0.92 else 0.7
        if self.owned and rng.random() < free_rate:
            index = rng.randrange(len(self.owned))
            self.owned[index], self.owned[-1] = self.owned[-1], self.owned[index]
            page, order = self.owned.pop()
            self.live_pages -= 1 << order
            self.freed.append((page, order))
            return Request(Op.FREE, order=order, page=page)

        order = self.pick_order()
        if rng.random() < self.batch_rate:
            return Request(Op.BATCH, order=order, count=rng.randint(1, BATCH_MAX))
        return Request(Op.ALLOC, order=order)

    def bad_request(self) -> Request:
        rng = self.rng
        build = self.env.build
        choice = rng.randrange(7)
        if choice == 0:
            return Request(3, order=self.pick_order(), count=rng.randrange(32), page=rng.randrange(build.num_pages))
        if choice == 1:
            return Request(rng.choice([Op.ALLOC, Op.FREE, Op.BATCH]), order=rng.randrange(build.max_order, 16), count=1)
        if choice == 2:
            return Request(Op.BATCH, order=self.pick_order(), count=rng.choice([0] + list(range(BATCH_MAX + 1, 32))))
        if choice == 3:
            return Request(Op.FREE, order=self.pick_order(), page=rng.randrange(build.num_pages, 1 << 32))
        if choice == 4 and self.freed:
            page, order = rng.choice(self.freed)
            return Request(Op.FREE, order=order, page=page)
        if choice == 5 and self.owned:
            page, order = rng.choice(self.owned)
            other = rng.choice([o for o in range(build.max_order) if o != order])
            return Request(Op.FREE, order=other, page=page)
        order = self.pick_order()
        return Request(Op.FREE, order=order, page=rng.randrange(build.num_pages >> order) << order)


async def drain_pool(env: Env) -> None:
    """Allocate every free block, largest order first."""
    await env.settle()
    build = env.build
    stream = 0
    for order in reversed(range(build.max_order)):
        remaining = env.model.free_count(order)
        while remaining > 0:
            count = min(BATCH_MAX, remaining)
            env.send(Request(Op.BATCH, order=order, count=count), stream % env.streams)
            stream += 1
            remaining -= count
        await env.settle()
    if any(env.model.free_count(order) for order in range(build.max_order)):
        env.fail("the pool still has free blocks after draining")


def top_blocks(env: Env) -> list[int]:
    """Live blocks of the top order, lowest first."""
    top = env.build.max_order - 1
    return sorted(page for page, order in env.model.live.items() if order == top)


async def carve(env: Env, order: int, stream: int = 0, base: Optional[int] = None) -> tuple[int, int]:
    """On a drained pool, free one top block and allocate its lowest order-k
    block. The buddy of that block is then the only free block of order k."""
    top = top_blocks(env)
    if base is None:
        if not top:
            env.fail("no live top-order block to carve")
        base = top[0]
    elif base not in top:
        env.fail(f"page {base} does not start a live top-order block")
    await env.do(Request(Op.FREE, order=env.build.max_order - 1, page=base), stream)
    ticket = await env.do(Request(Op.ALLOC, order=order), stream)
    env.expect(ticket, Status.OK, [base])
    buddy = base + (1 << order)
    if env.model.free_blocks(order) != [buddy]:
        env.fail(f"carving order {order} left free blocks {env.model.free_blocks(order)[:4]} instead of only {buddy}")
    return base, buddy


LEAF_WORD = 64


async def leaf_word_pool(env: Env, limit: int, avoid: tuple[int, int] = (0, 0)) -> list[int]:
    """On a drained pool, one free order-0 page in every leaf word below the
    limit whose first top-order block is live, outside the avoided range. The
    page is the second of its word and its buddy stays live. Returns the pages."""
    await env.settle()
    build = env.build
    top = build.max_order - 1
    size = 1 << top
    # Each piece of a word is split off in ascending order, so lowest-first
    # allocation lays every piece where it is wanted.
    chunk = min(LEAF_WORD, size)
    levels = range(1, chunk.bit_length() - 1)
    tops = {page for page, order in env.model.live.items() if order == top}
    pages = []
    for base in range(0, min(limit, build.num_pages), LEAF_WORD):
        block = base & ~(size - 1)
        if avoid[0] <= block < avoid[1] or block not in tops:
            continue
        if size <= LEAF_WORD or block == base:
            env.send(Request(Op.FREE, order=top, page=block), 0)
        env.send(Request(Op.BATCH, order=0, count=2), 0)
        for level in levels:
            env.send(Request(Op.ALLOC, order=level), 0)
        pages.append(base + 1)
        if len(pages) % 16 == 0:
            await env.settle()
    await env.settle()
    for index, page in enumerate(pages):
        env.send(Request(Op.FREE, order=0, page=page), index % env.streams)
    await env.settle()
    if env.model.free_blocks(0) != pages or env.model.capacity(1):
        env.fail(f"the leaf-word layout left free blocks {env.model.free_blocks(0)[:4]} and capacity {env.model.capacity(1)} at order 1")
    return pages


async def every_leaf_word_pool(env: Env, limit: int) -> list[int]:
    """On a drained pool, one free order-0 page in every leaf word below the
    limit that holds an unreserved page, and every other unreserved page
    live. The limit is a multiple of the top-order size. A word inside a
    block of 64 pages or more is laid out as leaf_word_pool does it. A word
    that starts with a smaller block has that block taken apart the same way,
    or keeps it when it is one page, so the free page's buddy is live or
    reserved. Returns the pages."""
    await env.settle()
    build = env.build
    model = env.model
    limit = min(limit, build.num_pages)
    if limit % (1 << (build.max_order - 1)):
        env.fail(f"the leaf-word layout needs a limit aligned to the top order, got {limit}")
    if any(model.free_count(order) for order in range(build.max_order)):
        env.fail("the leaf-word layout needs a drained pool")

    # Only the pieces of the block just freed are free while it is taken
    # apart, so lowest-first allocation lays every piece where it is wanted.
    # The chosen pages stay live until the end for the same reason.
    pages = []
    laid = set()
    for page, order in sorted((p, o) for p, o in model.live.items() if p < limit):
        size = 1 << order
        word = page // LEAF_WORD
        if size < LEAF_WORD and word in laid:
            continue
        if order == 0:
            pages.append(page)
            laid.add(word)
            continue
        env.send(Request(Op.FREE, order=order, page=page), 0)
        for base in range(page, page + size, LEAF_WORD):
            env.send(Request(Op.BATCH, order=0, count=2), 0)
            for level in range(1, min(size, LEAF_WORD).bit_length() - 1):
                env.send(Request(Op.ALLOC, order=level), 0)
            pages.append(base + 1)
            laid.add(base // LEAF_WORD)
        await env.settle()
    pages.sort()

    for index, page in enumerate(pages):
        env.send(Request(Op.FREE, order=0, page=page), index % env.streams)
    await env.settle()

    # Every word with an unreserved page holds exactly one free page
    if model.free_blocks(0) != pages or model.capacity(1):
        env.fail(f"the leaf-word layout left free blocks {model.free_blocks(0)[:4]} and capacity {model.capacity(1)} at order 1")
    for base in range(0, limit, LEAF_WORD):
        usable = any(not model.is_reserved(p) for p in range(base, base + LEAF_WORD))
        free = sum(1 for p in pages if base <= p < base + LEAF_WORD)
        if free != (1 if usable else 0):
            env.fail(f"the leaf word at page {base} holds {free} free pages")
    return pages


class StreamSource:
    """A request source on every stream that hears every response. A
    subclass sets env and gives source and on_response."""

    env: Env

    def start(self) -> None:
        self.env.listeners.append(self.on_response)
        for driver in self.env.drivers:
            driver.source = self.source

    def stop(self) -> None:
        for driver in self.env.drivers:
            driver.source = None
        if self.on_response in self.env.listeners:
            self.env.listeners.remove(self.on_response)


class LeafWordBatches(StreamSource):
    """Batches of 8 on every stream and of 16 on the last one, each stream
    freeing the blocks it got back before it asks again."""

    def __init__(self, env: Env, rounds: int):
        self.env = env
        self.rounds = rounds
        self.wide = env.streams - 1
        self.owed: list[list[int]] = [[] for _ in range(env.streams)]
        self.issued = [0] * env.streams

    def on_response(self, ticket: Ticket) -> None:
        if ticket.request.op == Op.BATCH and ticket.status == Status.OK:
            self.owed[ticket.stream].extend(ticket.pages)

    def source(self, stream: int) -> Optional[Request]:
        if self.owed[stream]:
            return Request(Op.FREE, order=0, page=self.owed[stream].pop(), gap=0)
        if self.issued[stream] >= self.rounds:
            self.env.drivers[stream].source = None
            return None
        self.issued[stream] += 1
        return Request(Op.BATCH, order=0, count=BATCH_MAX if stream == self.wide else 8, gap=0)
