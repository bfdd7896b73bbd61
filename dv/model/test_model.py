"""Checks of the reference model and the overlap statistic."""

from __future__ import annotations

import random
import time

import pytest

from overlap import format_overlap, overlap_shares, overlap_times
from tkv_model import BuddyModel, Op, Status
from tkv_reg_model import CTRL, CTRL_REINIT, RSV_BASE, RSV_COUNT, RegisterModel

FIELD_LIMIT = 1 << 32

# Reserved range sets, as (base, count) pairs
NO_RESERVED = [(0, 0)] * 4
UNALIGNED_OVERLAPPING = [(5, 6), (8, 20), (100, 0), (5000, 10)]
EDGES = [(0, 3), (3, 1), (4090, 100), (FIELD_LIMIT - 1, 0)]
SCATTERED = [(1, 1), (63, 2), (129, 127), (1024, 1), (2047, 3), (3000, 500), (3100, 10), (4095, 1)]
TAIL_OF_POOL = [(1000, FIELD_LIMIT - 1001), (7, 0)]
RESERVED_SETS = {
    "none": NO_RESERVED,
    "unaligned_overlapping": UNALIGNED_OVERLAPPING,
    "edges": EDGES,
    "scattered": SCATTERED,
    "tail_of_pool": TAIL_OF_POOL,
}


class BruteAllocator:
    """Per-page arrays, searched and merged by scanning the whole pool."""

    def __init__(self, num_pages, max_order, reserved):
        self.num_pages = num_pages
        self.max_order = max_order
        self.reserved = [False] * num_pages
        for base, count in reserved:
            for page in range(base, min(base + count, num_pages)):
                self.reserved[page] = True

        # Order of the free or live block that starts at each page, else -1
        self.free_at = [-1] * num_pages
        self.live_at = [-1] * num_pages

        page = 0
        while page < num_pages:
            if self.reserved[page]:
                page += 1
                continue
            for order in range(max_order - 1, -1, -1):
                size = 1 << order
                if page % size == 0 and page + size <= num_pages and not any(self.reserved[page : page + size]):
                    break
            self.free_at[page] = order
            page += 1 << order
        self.initial = self.free_blocks_all()

    def free_blocks_all(self):
        return [(page, order) for page, order in enumerate(self.free_at) if order >= 0]

    def free_blocks(self, order):
        return [page for page in range(0, self.num_pages, 1 << order) if self.free_at[page] == order]

    def live(self):
        return {page: order for page, order in enumerate(self.live_at) if order >= 0}

    def alloc_one(self, order):
        for source in range(order, self.max_order):
            if source not in self.free_at:
                continue
            page = self.free_at.index(source)
            self.free_at[page] = -1
            for split in range(source - 1, order - 1, -1):
                self.free_at[page + (1 << split)] = split
            self.live_at[page] = order
            return page
        return None

    def coalesce(self):
        changed = True
        while changed:
            changed = False
            for order in range(self.max_order - 1):
                size = 1 << order
                for page in range(0, self.num_pages, 2 * size):
                    if self.free_at[page] == order and self.free_at[page + size] == order:
                        self.free_at[page + size] = -1
                        self.free_at[page] = order + 1
                        changed = True

    def apply(self, op, order, count, page):
        is_free = op == Op.FREE
        rows = [
            (Status.BAD_REQUEST, lambda: op == Op.RSVD or order >= self.max_order),
            (Status.BAD_REQUEST, lambda: op == Op.BATCH and (count == 0 or count > 16)),
            (Status.BAD_RANGE, lambda: is_free and page >= self.num_pages),
            (Status.MISALIGNED, lambda: is_free and page % (1 << order) != 0),
            (Status.NOT_ALLOCATED, lambda: is_free and self.live_at[page] < 0),
            (Status.WRONG_ORDER, lambda: is_free and self.live_at[page] != order),
        ]
        for status, matches in rows:
            if matches():
                return status, []

        if is_free:
            self.live_at[page] = -1
            self.free_at[page] = order
            self.coalesce()
            return Status.OK, []

        # Try the whole batch on the arrays and put them back if it falls short
        saved = (list(self.free_at), list(self.live_at))
        pages = []
        for _ in range(1 if op == Op.ALLOC else count):
            block = self.alloc_one(order)
            if block is None:
                self.free_at, self.live_at = saved
                return Status.NO_SPACE, []
            pages.append(block)
        return Status.OK, pages


def model_state(model):
    return (
        [model.free_blocks(order) for order in range(model.max_order)],
        dict(model.live),
    )


def assert_same_state(model, brute, brute_live):
    model_free = sorted((page, order) for order in range(model.max_order) for page in model.free_blocks(order))
    assert model_free == brute.free_blocks_all(), "free blocks differ"
    for order in range(model.max_order):
        assert model.free_count(order) == brute.free_at.count(order), f"free count of order {order} differs"
    assert model.live == brute_live, "live blocks differ"


def random_request(rng, brute, live, recently_freed, fill):
    """One request drawn from the brute-force state, so the model under test
    never steers its own stimulus."""
    n = brute.num_pages
    top = brute.max_order - 1
    free_share = 0.1 if fill else 0.7

    if live and rng.random() < free_share:
        page, order = rng.choice(live)
        return Op.FREE, order, rng.randrange(32), page

    # Small orders mostly, and large ones often while filling
    def pick_order(rate):
        if rng.random() < 0.03:
            return rng.randrange(16)
        order = min(int(rng.expovariate(rate)), top)
        return top - order if fill and rng.random() < 0.4 else order

    roll = rng.random()
    if roll < 0.5:
        return Op.ALLOC, pick_order(0.5), rng.randrange(32), rng.randrange(FIELD_LIMIT)
    if roll < 0.75:
        order = pick_order(0.7)
        count = rng.randint(1, 16) if rng.random() < 0.9 else rng.choice([0, 17, 31])
        return Op.BATCH, order, count, rng.randrange(FIELD_LIMIT)
    if roll < 0.78:
        return Op.RSVD, rng.randrange(16), rng.randrange(32), rng.randrange(FIELD_LIMIT)

    # Invalid or doubtful frees
    kind = rng.randrange(6)
    if kind == 0 and recently_freed:
        page, order = rng.choice(recently_freed)
    elif kind == 1 and live:
        page, order = rng.choice(live)
        order = rng.choice([other for other in range(brute.max_order) if other != order] or [order])
    elif kind == 2:
        page = rng.randrange(n)
        while not brute.reserved[page] and rng.random() < 0.99:
            page = rng.randrange(n)
        order = 0
    elif kind == 3:
        page, order = rng.randrange(n, FIELD_LIMIT), rng.randrange(16)
    elif kind == 4 and live:
        page, order = rng.choice(live)
        page += rng.randrange(1, 1 << order) if order else 0
    else:
        page, order = rng.randrange(n), rng.randrange(brute.max_order)
    return Op.FREE, order, rng.randrange(32), page


def run_random(num_pages, max_order, reserved, seed, steps):
    rng = random.Random(seed)
    model = BuddyModel(num_pages, max_order, reserved)
    brute = BruteAllocator(num_pages, max_order, reserved)
    assert model.initial_blocks == brute.initial
    assert model.is_initial()
    model.check_invariants()

    seen = {status: 0 for status in Status}
    recently_freed = []
    fill = True
    phase_steps = 0
    brute_live = brute.live()
    for step in range(steps):
        # Fill until the pool runs dry, then drain for a while
        phase_steps += 1
        if fill and (seen[Status.NO_SPACE] and phase_steps > 300 or phase_steps > 600):
            fill, phase_steps = False, 0
        elif not fill and phase_steps > 200:
            fill, phase_steps = True, 0

        live = list(brute_live.items())
        op, order, count, page = random_request(rng, brute, live, recently_freed, fill)

        expected = brute.apply(op, order, count, page)
        got = model.apply(op, order, count, page)
        assert got == expected, f"step {step}: {Op(op).name} order {order} count {count} page {page}"
        seen[got[0]] += 1
        if op == Op.FREE and got[0] == Status.OK:
            recently_freed = (recently_freed + [(page, order)])[-32:]

        brute_live = brute.live()
        model.check_invariants()
        assert_same_state(model, brute, brute_live)

    # Free the rest in random order
    live = list(brute_live.items())
    rng.shuffle(live)
    for index, (page, order) in enumerate(live):
        assert model.apply(Op.FREE, order, 0, page) == brute.apply(Op.FREE, order, 0, page) == (Status.OK, [])
        if index % 16 == 0:
            model.check_invariants()
    model.check_invariants()
    assert_same_state(model, brute, brute.live())
    assert model.is_initial()
    assert brute.free_blocks_all() == brute.initial
    return seen


# Random traffic against the brute-force allocator


@pytest.mark.parametrize("max_order", [4, 10])
@pytest.mark.parametrize("reserved_name", sorted(RESERVED_SETS))
def test_random_against_brute_force(max_order, reserved_name):
    seed = 1000 * max_order + sorted(RESERVED_SETS).index(reserved_name)
    seen = run_random(4096, max_order, RESERVED_SETS[reserved_name], seed, steps=800)

    # The traffic must reach every status, or the comparison proves little
    assert all(seen[status] > 0 for status in Status), {status.name: hits for status, hits in seen.items()}


@pytest.mark.parametrize("seed", range(4))
def test_random_small_pool(seed):
    rng = random.Random(seed)
    ranges = [(rng.randrange(80), rng.randrange(12)) for _ in range(rng.randint(1, 8))]
    run_random(64, rng.randint(1, 7), ranges, seed + 50, steps=600)


def test_initial_pool_against_brute_force():
    rng = random.Random(7)
    for _ in range(150):
        num_pages = 1 << rng.randint(6, 12)
        max_order = rng.randint(1, 10)
        ranges = []
        for _ in range(rng.randint(1, 8)):
            base = rng.choice([rng.randrange(num_pages), rng.randrange(2 * num_pages), rng.randrange(FIELD_LIMIT)])
            count = rng.choice([0, rng.randrange(1, 40), rng.randrange(num_pages), rng.randrange(FIELD_LIMIT - base)])
            ranges.append((base, count))
        model = BuddyModel(num_pages, max_order, ranges)
        brute = BruteAllocator(num_pages, max_order, ranges)
        assert model.initial_blocks == brute.initial, ranges
        model.check_invariants()
        assert model.reserved_pages == sum(brute.reserved)


# Directed cases from the interface specification


def test_split_example():
    # Only the order-3 block at page 8 is free
    model = BuddyModel(4096, 4, [(0, 8), (16, 4096 - 16)])
    assert model.initial_blocks == [(8, 3)]

    assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.OK, [8])
    assert model.free_blocks(0) == [9]
    assert model.free_blocks(1) == [10]
    assert model.free_blocks(2) == [12]
    assert model.free_blocks(3) == []
    model.check_invariants()


def test_free_order_of_and_reserved_ranges():
    model = BuddyModel(4096, 4, [(0, 8), (16, 4096 - 16)])
    model.apply(Op.ALLOC, 0, 0, 0)
    assert [model.free_order_of(page) for page in range(8, 16)] == [None, 0, 1, 1, 2, 2, 2, 2]
    assert model.free_order_of(0) is None
    assert model.reserved_ranges == [(0, 8), (16, 4096)]


def test_reserved_range_example():
    model = BuddyModel(1 << 12, 4, [(5, 6)])
    expected = [(0, 2), (4, 0), (11, 0), (12, 2)] + [(page, 3) for page in range(16, 1 << 12, 8)]
    assert model.initial_blocks == expected
    for page in range(5, 11):
        assert model.is_reserved(page)
    model.check_invariants()


def test_lowest_block_of_smallest_order():
    # Free blocks: order 0 at 4 and 11, order 2 at 0 and 12, order 3 from 16
    model = BuddyModel(1 << 12, 4, [(5, 6)])
    assert model.apply(Op.ALLOC, 1, 0, 0) == (Status.OK, [0])
    assert model.free_blocks(1) == [2]
    assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.OK, [4])
    assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.OK, [11])
    assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.OK, [2])
    assert model.apply(Op.ALLOC, 3, 0, 0) == (Status.OK, [16])
    model.check_invariants()


def test_every_status_code():
    # Live: order 1 at 0 and order 0 at 2. Free: order 0 at 3, order 2 at 4.
    model = BuddyModel(4096, 4, [(4000, 8)])
    assert model.apply(Op.ALLOC, 1, 0, 0) == (Status.OK, [0])
    assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.OK, [2])
    before = model_state(model)

    cases = [
        # Bad requests, ahead of every other row
        ((Op.RSVD, 0, 1, 0), Status.BAD_REQUEST),
        ((Op.RSVD, 15, 31, FIELD_LIMIT - 1), Status.BAD_REQUEST),
        ((Op.ALLOC, 4, 0, 0), Status.BAD_REQUEST),
        ((Op.ALLOC, 15, 0, 0), Status.BAD_REQUEST),
        ((Op.BATCH, 0, 0, 0), Status.BAD_REQUEST),
        ((Op.BATCH, 0, 17, 0), Status.BAD_REQUEST),
        ((Op.BATCH, 0, 31, 0), Status.BAD_REQUEST),
        ((Op.BATCH, 4, 4, 0), Status.BAD_REQUEST),
        ((Op.FREE, 4, 0, 0), Status.BAD_REQUEST),
        ((Op.FREE, 9, 0, FIELD_LIMIT - 1), Status.BAD_REQUEST),
        # Bad range, ahead of alignment
        ((Op.FREE, 0, 0, 4096), Status.BAD_RANGE),
        ((Op.FREE, 3, 0, 4097), Status.BAD_RANGE),
        ((Op.FREE, 0, 0, FIELD_LIMIT - 1), Status.BAD_RANGE),
        # Misaligned, ahead of the allocation checks
        ((Op.FREE, 1, 0, 1), Status.MISALIGNED),
        ((Op.FREE, 1, 0, 3), Status.MISALIGNED),
        ((Op.FREE, 3, 0, 2), Status.MISALIGNED),
        ((Op.FREE, 2, 0, 4095), Status.MISALIGNED),
        # Not allocated: inside a live block, free, never touched, reserved
        ((Op.FREE, 0, 0, 1), Status.NOT_ALLOCATED),
        ((Op.FREE, 0, 0, 3), Status.NOT_ALLOCATED),
        ((Op.FREE, 2, 0, 4), Status.NOT_ALLOCATED),
        ((Op.FREE, 0, 0, 200), Status.NOT_ALLOCATED),
        ((Op.FREE, 0, 0, 4000), Status.NOT_ALLOCATED),
        ((Op.FREE, 3, 0, 4000), Status.NOT_ALLOCATED),
        ((Op.FREE, 0, 0, 4007), Status.NOT_ALLOCATED),
        # Wrong order
        ((Op.FREE, 0, 0, 0), Status.WRONG_ORDER),
        ((Op.FREE, 2, 0, 0), Status.WRONG_ORDER),
        ((Op.FREE, 1, 0, 2), Status.WRONG_ORDER),
    ]
    for request, status in cases:
        assert model.apply(*request) == (status, []), request
        assert model_state(model) == before, request

    # No space
    small = BuddyModel(4096, 4, [(8, 4096 - 8)])
    assert small.apply(Op.ALLOC, 3, 0, 0) == (Status.OK, [0])
    assert small.apply(Op.ALLOC, 0, 0, 0) == (Status.NO_SPACE, [])
    assert small.apply(Op.BATCH, 0, 1, 0) == (Status.NO_SPACE, [])

    # OK, with the fields that the operation does not read set to anything
    assert model.apply(Op.FREE, 1, 31, 0) == (Status.OK, [])
    assert model.apply(Op.ALLOC, 0, 31, FIELD_LIMIT - 1) == (Status.OK, [3])
    assert model.apply(Op.BATCH, 0, 2, FIELD_LIMIT - 1) == (Status.OK, [0, 1])
    model.check_invariants()


def test_field_ranges_are_enforced():
    model = BuddyModel(4096, 4)
    requests = [
        (4, 0, 0, 0),
        (-1, 0, 0, 0),
        (Op.ALLOC, 16, 0, 0),
        (Op.BATCH, 0, 32, 0),
        (Op.FREE, 0, 0, FIELD_LIMIT),
        (Op.FREE, 0, 0, -1),
    ]
    for request in requests:
        with pytest.raises(ValueError):
            model.apply(*request)
    with pytest.raises(ValueError):
        BuddyModel(4096, 4, [(FIELD_LIMIT, 1)])
    with pytest.raises(ValueError):
        BuddyModel(3000, 4)
    assert model.is_initial()


def test_batch_short_of_capacity_changes_nothing():
    # Five order-0 blocks' worth of pool: an order-2 block at 0 and page 4
    model = BuddyModel(4096, 4, [(5, 4096 - 5)])
    assert model.initial_blocks == [(0, 2), (4, 0)]
    assert model.capacity(0) == 5
    before = model_state(model)

    # The first five blocks exist, the sixth does not
    assert model.apply(Op.BATCH, 0, 6, 0) == (Status.NO_SPACE, [])
    assert model_state(model) == before
    assert model.apply(Op.BATCH, 0, 16, 0) == (Status.NO_SPACE, [])
    assert model.apply(Op.BATCH, 1, 3, 0) == (Status.NO_SPACE, [])
    assert model_state(model) == before

    assert model.apply(Op.BATCH, 0, 5, 0) == (Status.OK, [4, 0, 1, 2, 3])
    assert model.capacity(0) == 0
    model.check_invariants()


def test_batch_equals_back_to_back_allocs():
    rng = random.Random(3)
    for trial in range(40):
        reserved = [(rng.randrange(4096), rng.randrange(200)) for _ in range(4)]
        batch = BuddyModel(4096, 10, reserved)
        single = BuddyModel(4096, 10, reserved)
        live = []
        for _ in range(60):
            if live and rng.random() < 0.4:
                page, order = live.pop(rng.randrange(len(live)))
                assert batch.apply(Op.FREE, order, 0, page) == single.apply(Op.FREE, order, 0, page)
                continue
            order = rng.randrange(6)
            count = rng.randint(1, 16)
            status, pages = batch.apply(Op.BATCH, order, count, 0)
            if status == Status.OK:
                assert len(pages) == count
                expected = [single.apply(Op.ALLOC, order, 0, 0) for _ in range(count)]
                assert expected == [(Status.OK, [page]) for page in pages]
                live += [(page, order) for page in pages]
            else:
                assert status == Status.NO_SPACE
                assert single.capacity(order) < count
            assert model_state(batch) == model_state(single)


def test_free_merges_then_alloc_takes_merged_block():
    # Only the order-3 block at page 8
    model = BuddyModel(4096, 4, [(0, 8), (16, 4096 - 16)])
    assert model.apply(Op.ALLOC, 2, 0, 0) == (Status.OK, [8])
    assert model.apply(Op.ALLOC, 2, 0, 0) == (Status.OK, [12])
    assert model.apply(Op.ALLOC, 3, 0, 0) == (Status.NO_SPACE, [])

    assert model.apply(Op.FREE, 2, 0, 12) == (Status.OK, [])
    assert model.free_blocks(2) == [12]
    assert model.apply(Op.FREE, 2, 0, 8) == (Status.OK, [])
    assert model.free_blocks(2) == []
    assert model.free_blocks(3) == [8]

    assert model.apply(Op.ALLOC, 3, 0, 0) == (Status.OK, [8])
    model.check_invariants()


def test_free_next_to_alloc_of_buddy():
    # Free after the buddy's allocation: no merge
    model = BuddyModel(4096, 4, [(0, 8), (16, 4096 - 16)])
    assert model.apply(Op.BATCH, 0, 2, 0) == (Status.OK, [8, 9])
    assert model.apply(Op.FREE, 0, 0, 8) == (Status.OK, [])
    assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.OK, [8])
    assert model.free_blocks(0) == []

    # Free before it: the merged block is split again and X comes back
    model = BuddyModel(4096, 4, [(0, 8), (16, 4096 - 16)])
    assert model.apply(Op.BATCH, 0, 8, 0) == (Status.OK, list(range(8, 16)))
    assert model.apply(Op.FREE, 0, 0, 11) == (Status.OK, [])
    assert model.apply(Op.FREE, 0, 0, 10) == (Status.OK, [])
    assert model.free_blocks(1) == [10]
    assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.OK, [10])
    assert model.free_blocks(0) == [11]
    model.check_invariants()


def test_double_free():
    model = BuddyModel(4096, 10)
    assert model.apply(Op.ALLOC, 5, 0, 0) == (Status.OK, [0])
    assert model.apply(Op.FREE, 5, 0, 0) == (Status.OK, [])
    assert model.is_initial()
    assert model.apply(Op.FREE, 5, 0, 0) == (Status.NOT_ALLOCATED, [])
    assert model.is_initial()

    # Top order, where no merge happens
    assert model.apply(Op.ALLOC, 9, 0, 0) == (Status.OK, [0])
    assert model.apply(Op.FREE, 9, 0, 0) == (Status.OK, [])
    assert model.apply(Op.FREE, 9, 0, 0) == (Status.NOT_ALLOCATED, [])
    assert model.apply(Op.FREE, 8, 0, 0) == (Status.NOT_ALLOCATED, [])
    assert model.is_initial()


def test_merge_stops_below_max_order():
    model = BuddyModel(4096, 4)
    assert model.apply(Op.BATCH, 3, 2, 0) == (Status.OK, [0, 8])
    assert model.apply(Op.FREE, 3, 0, 0) == (Status.OK, [])
    assert model.apply(Op.FREE, 3, 0, 8) == (Status.OK, [])
    assert model.free_blocks(3)[:2] == [0, 8]
    assert model.is_initial()
    model.check_invariants()


def test_reserved_pages_never_handed_out():
    ranges = [(3, 5), (17, 1), (30, 40), (4000, 200)]
    model = BuddyModel(4096, 10, ranges)
    brute = BruteAllocator(4096, 10, ranges)
    handed = []
    while True:
        status, pages = model.apply(Op.ALLOC, 0, 0, 0)
        if status != Status.OK:
            assert status == Status.NO_SPACE
            break
        handed += pages
    assert len(handed) == 4096 - model.reserved_pages
    assert not any(brute.reserved[page] for page in handed)
    for page in range(4096):
        if brute.reserved[page]:
            assert model.apply(Op.FREE, 0, 0, page) == (Status.NOT_ALLOCATED, [])
    model.check_invariants()


def test_whole_pool_reserved():
    model = BuddyModel(4096, 4, [(0, 4096)])
    assert model.initial_blocks == []
    assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.NO_SPACE, [])
    assert model.apply(Op.FREE, 0, 0, 0) == (Status.NOT_ALLOCATED, [])
    model.check_invariants()
    assert model.is_initial()


def test_reset_restores_initial_pool():
    model = BuddyModel(4096, 10, UNALIGNED_OVERLAPPING)
    for order in range(10):
        model.apply(Op.ALLOC, order, 0, 0)
    assert not model.is_initial()
    model.reset()
    assert model.is_initial()
    assert not model.live
    model.check_invariants()


def test_range_writes_during_a_build():
    # A build keeps the ranges of its start, and the registers read back what was written
    regs = RegisterModel(1 << 12, 4, 1, 2, 6, reserved=[(5, 6)])
    pool = regs.build_model()
    regs.write(RSV_BASE, 100, 0xF, pool)
    regs.write(RSV_COUNT, 7, 0xF, pool)
    assert regs.expected(RSV_BASE, pool) == 100 and regs.expected(RSV_COUNT, pool) == 7
    assert regs.build_model().reserved_entries == ((5, 6), (0, 0))

    # REINIT takes the registers of its write, and writes during it wait for the next one
    regs.write(CTRL, CTRL_REINIT, 0xF, pool)
    regs.write(RSV_COUNT + 4, 3, 0xF, pool)
    regs.write(RSV_BASE + 4, 9, 0xF, pool)
    regs.write(CTRL, CTRL_REINIT, 0xF, pool)
    assert regs.build_model().reserved_entries == ((100, 7), (0, 0))
    regs.init_done()
    regs.write(CTRL, CTRL_REINIT, 0xF, pool)
    assert regs.build_model().reserved_entries == ((100, 7), (9, 3))

    # A reset brings the parameters back for the registers and the build
    regs.write(RSV_BASE, 200, 0xF, pool)
    regs.reset()
    assert regs.ranges == [(5, 6), (0, 0)]
    assert regs.build_model().reserved_entries == ((5, 6), (0, 0))
    regs.write(CTRL, CTRL_REINIT, 0xF, pool)
    assert regs.build_model().reserved_entries == ((5, 6), (0, 0))


def test_reinit_during_reset_build_ignored():
    # The build after a reset runs with the parameters, and a REINIT in it is lost
    regs = RegisterModel(1 << 12, 4, 1, 2, 6, reserved=[(5, 6)])
    regs.reset_in_build()
    pool = regs.build_model()
    regs.write(RSV_BASE, 100, 0xF, pool)
    regs.write(RSV_COUNT, 7, 0xF, pool)
    assert not regs.write(CTRL, CTRL_REINIT, 0xF, pool)["taken"]
    assert regs.build_model().reserved_entries == ((5, 6), (0, 0))
    assert regs.irq_check(0) is None

    # After its end the written ranges are built
    regs.init_done()
    assert regs.irq_check(0) is not None
    assert regs.write(CTRL, CTRL_REINIT, 0xF, pool)["taken"]
    assert regs.build_model().reserved_entries == ((100, 7), (0, 0))


def test_invariant_check_catches_corruption():
    # Live: order 0 at 0 and order 2 at 4. Free: order 0 at 1, order 1 at 2.
    def corrupted(change):
        model = BuddyModel(4096, 4, [(64, 8)])
        assert model.apply(Op.ALLOC, 0, 0, 0) == (Status.OK, [0])
        assert model.apply(Op.ALLOC, 2, 0, 0) == (Status.OK, [4])
        change(model)
        return model

    def overlap_live(model):
        model._live[1] = 0

    def free_over_live(model):
        model._remove(0, 1)
        model._insert(1, 0)

    def free_on_reserved(model):
        model._insert(0, 64)

    def lost_capacity(model):
        model._remove(0, 1)

    def free_buddies(model):
        del model._live[4]
        model._insert(1, 4)
        model._insert(1, 6)

    def misaligned(model):
        model._remove(3, 8)
        model._insert(3, 9)

    def outside_pool(model):
        model._insert(0, 4096)

    def heap_out_of_step(model):
        del model._live[4]
        model._free[2].add(4)

    cases = [
        (overlap_live, "overlaps"),
        (free_over_live, "overlaps"),
        (free_on_reserved, "reserved"),
        (lost_capacity, "unreserved pages"),
        (free_buddies, "both free"),
        (misaligned, "not aligned"),
        (outside_pool, "outside the pool"),
        (heap_out_of_step, "missing from the heap"),
    ]
    for change, message in cases:
        model = corrupted(change)
        with pytest.raises(AssertionError, match=message):
            model.check_invariants()
    corrupted(lambda model: None).check_invariants()


def test_full_size_speed():
    rng = random.Random(11)
    reserved = [(0, 5), (123457, 3000), (1 << 19, 1), ((1 << 20) - 7, 100)]
    for max_order in (4, 10):
        start = time.perf_counter()
        model = BuddyModel(1 << 20, max_order, reserved)
        live = []
        for step in range(20000):
            if live and rng.random() < 0.45:
                page, order = live.pop(rng.randrange(len(live)))
                assert model.apply(Op.FREE, order, 0, page) == (Status.OK, [])
            elif rng.random() < 0.2:
                order = rng.randrange(max_order)
                status, pages = model.apply(Op.BATCH, order, rng.randint(1, 16), 0)
                live += [(page, order) for page in pages]
            else:
                order = min(int(rng.expovariate(0.5)), max_order - 1)
                status, pages = model.apply(Op.ALLOC, order, 0, 0)
                live += [(page, order) for page in pages]
        model.check_invariants()
        for page, order in live:
            assert model.apply(Op.FREE, order, 0, page) == (Status.OK, [])
        assert model.is_initial()
        model.check_invariants()
        assert time.perf_counter() - start < 15


# Overlap statistic


def overlap_times_by_intervals(lifetimes):
    """The four steps of the method as written, one test per lifetime and
    elementary interval."""
    sequence = sorted(time for lifetime in lifetimes for time in lifetime)
    elementary = [(x, y) for x, y in zip(sequence, sequence[1:]) if x != y]
    times = {}
    for x, y in elementary:
        covering = sum(1 for start, end in lifetimes if start <= x and end >= y)
        if covering:
            times[covering] = times.get(covering, 0) + (y - x)
    return times


def test_overlap_six_lifetime_example():
    # The intervals of the cited figure cannot be read from its text, so
    # these six are built to give its quoted shares of 58%, 25% and 17%.
    lifetimes = [(0, 6), (3, 9), (4, 6), (10, 12), (11, 13), (12, 13)]
    assert overlap_times(lifetimes) == {1: 7, 2: 3, 3: 2}
    assert overlap_times_by_intervals(lifetimes) == {1: 7, 2: 3, 3: 2}

    shares = overlap_shares(lifetimes, max_level=3)
    assert [round(100 * shares[level]) for level in (1, 2, 3)] == [58, 25, 17]
    assert format_overlap(shares) == "in flight 1: 58.3%  2: 25.0%  3+: 16.7%"


def test_overlap_hand_built_cases():
    # One lifetime, gaps, shared end points and a zero-length lifetime
    assert overlap_times([(5, 9)]) == {1: 4}
    assert overlap_times([(0, 2), (4, 6)]) == {1: 4}
    assert overlap_times([(0, 4), (4, 8)]) == {1: 8}
    assert overlap_times([(0, 4), (0, 4), (0, 4)]) == {3: 4}
    assert overlap_times([(3, 3), (0, 10)]) == {1: 10}
    assert overlap_times([]) == {}

    # Levels above the top one fold into it
    stacked = [(0, 10)] * 10 + [(10, 20)]
    shares = overlap_shares(stacked, max_level=8)
    assert shares[8] == pytest.approx(0.5)
    assert shares[1] == pytest.approx(0.5)
    assert sum(shares.values()) == pytest.approx(1.0)
    assert format_overlap(shares).endswith("8+: 50.0%")

    assert overlap_shares([], max_level=2) == {1: 0.0, 2: 0.0}
    assert format_overlap(overlap_shares([])) == "in flight: no request lifetimes recorded"
    with pytest.raises(ValueError):
        overlap_times([(5, 4)])


def test_overlap_sweep_matches_direct_method():
    rng = random.Random(5)
    for _ in range(300):
        lifetimes = []
        for _ in range(rng.randint(1, 25)):
            start = rng.randrange(100)
            lifetimes.append((start, start + rng.randrange(30)))
        expected = overlap_times_by_intervals(lifetimes)
        assert overlap_times(lifetimes) == expected

        total = sum(expected.values())
        shares = overlap_shares(lifetimes, max_level=4)
        for level in range(1, 5):
            duration = sum(value for key, value in expected.items() if (key == level or (level == 4 and key > 4)))
            assert shares[level] == pytest.approx(duration / total if total else 0.0)
