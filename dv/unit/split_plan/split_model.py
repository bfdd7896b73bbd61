"""Reference models of the allocation plan and of the split engine's output."""

from __future__ import annotations

from dataclasses import dataclass, field

BATCH_MAX = 16


@dataclass
class Plan:
    fits: bool
    take: list[int]
    src_order: int | None = None
    src_used: int | None = None
    # Pieces of the last source block that no allocation used, per order
    tails: list[int] = field(default_factory=list)


def capacity(counts: list[int], order: int) -> int:
    """Free capacity at one order in its own blocks, saturated at the batch limit."""
    total = sum(count << (j - order) for j, count in enumerate(counts) if j >= order)
    return min(BATCH_MAX, total)


def plan_model(order: int, count: int, counts: list[int]) -> Plan:
    """Run `count` single allocations of `order` on abstract free counts.

    Each allocation takes the smallest nonempty order j >= order. A block at j
    is either one of the original free blocks (a pop from that order's map) or
    a piece left by an earlier split. Taking it decrements j and adds one piece
    at every order from `order` to j-1.
    """
    max_order = len(counts)
    original = list(counts)
    pieces = [0] * max_order
    take = [0] * max_order
    last_pop = None

    for index in range(count):
        source = next((j for j in range(order, max_order) if original[j] + pieces[j] > 0), None)
        if source is None:
            return Plan(fits=False, take=[0] * max_order)
        if pieces[source]:
            # A piece exists only at an order whose own blocks ran out before the split
            assert original[source] == 0
            pieces[source] -= 1
        else:
            original[source] -= 1
            take[source] += 1
            last_pop = (source, index)
        for m in range(order, source):
            pieces[m] += 1

    src_order, first_index = last_pop
    assert src_order == max(j for j in range(max_order) if take[j])
    return Plan(
        fits=True,
        take=take,
        src_order=src_order,
        src_used=count - first_index,
        tails=pieces,
    )


@dataclass
class Split:
    pages: list[int]
    popped: list[int]
    # Tail block per order in that order's numbering, None where there is none
    tails: list[int | None]


def split_model(order: int, count: int, queues: list[list[int]]) -> Split:
    """Run `count` single allocations on concrete per-order free lists.

    `queues[j]` holds the lowest free blocks of order j in ascending order, in
    order-j numbering. Each allocation takes the lowest block of the smallest
    nonempty order j >= order, keeps its lowest 2^order pages and frees the
    upper halves at orders j-1 down to `order`.
    """
    max_order = len(queues)
    free = [[(block, True) for block in queue] for queue in queues]
    popped = [0] * max_order
    pages = []

    for _ in range(count):
        source = next(j for j in range(order, max_order) if free[j])
        free[source].sort()
        block, is_original = free[source].pop(0)
        if is_original:
            popped[source] += 1
        page = block << source
        for m in range(source - 1, order - 1, -1):
            free[m].append(((page >> m) | 1, False))
        pages.append(page)

    tails: list[int | None] = [None] * max_order
    for m in range(max_order):
        pieces = [block for block, is_original in free[m] if not is_original]
        assert len(pieces) <= 1
        if pieces:
            tails[m] = pieces[0]
    return Split(pages=pages, popped=popped, tails=tails)
