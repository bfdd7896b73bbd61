"""cocotb tests of the allocation planner and the split engine."""

from __future__ import annotations

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from split_model import BATCH_MAX, Split, capacity, plan_model, split_model

ORDERS_MAX = 10
COUNT_W = 5
FREE_W = 21
PAGE_W = 20
QUEUE_DEPTH = 16
OP_ALLOC = 0
OP_BATCH = 2
ST_OK = 0
ST_NO_SPACE = 1

MAX_ORDER = int(os.environ["TKV_MAX_ORDER"])
NUM_PAGES = int(os.environ["TKV_NUM_PAGES"])
SEED = int(os.environ.get("TKV_SEED", "1"))


def pack(values: list[int], width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        assert 0 <= value < (1 << width)
        word |= value << (width * index)
    return word


def unpack(word: int, width: int, count: int) -> list[int]:
    return [(word >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def read(handle) -> int:
    return int(handle.value)


def drive_counts(dut, order: int, count: int, counts: list[int]) -> None:
    dut.i_order.value = order
    dut.i_count.value = count
    dut.i_free_count.value = pack(counts, FREE_W)
    dut.i_cap.value = pack([capacity(counts, m) for m in range(MAX_ORDER)], COUNT_W)


def random_count(rng: random.Random, order: int) -> int:
    limit = NUM_PAGES >> order
    roll = rng.random()
    if roll < 0.45:
        value = 0
    elif roll < 0.70:
        value = rng.randint(1, 3)
    elif roll < 0.85:
        value = rng.randint(4, 20)
    elif roll < 0.93:
        value = rng.choice([15, 16, 17, 31, 32, 33])
    else:
        value = rng.randint(16, limit)
    return min(value, limit)


def corner_vectors():
    """Every order and count against a single nonempty order of edge sizes."""
    for order in range(MAX_ORDER):
        for count in range(1, BATCH_MAX + 1):
            yield order, count, [0] * MAX_ORDER
            for source in range(MAX_ORDER):
                for size in (1, 2, 3, 8, 15, 16, 17, NUM_PAGES >> source):
                    counts = [0] * MAX_ORDER
                    counts[source] = min(size, NUM_PAGES >> source)
                    yield order, count, counts


def exact_vectors(rng: random.Random, number: int):
    """Counts trimmed until the capacity sits at, just above or just below N."""
    for _ in range(number):
        order = rng.randrange(MAX_ORDER)
        count = rng.randint(1, BATCH_MAX)
        counts = [random_count(rng, m) for m in range(MAX_ORDER)]
        while capacity(counts, order) > count:
            nonzero = [m for m in range(order, MAX_ORDER) if counts[m]]
            source = rng.choice(nonzero)
            counts[source] = rng.randrange(counts[source]) if counts[source] > 4 else counts[source] - 1
        counts[order] += rng.choice([0, 0, 1])
        yield order, count, counts


def random_vectors(rng: random.Random, number: int):
    for _ in range(number):
        order = rng.randrange(MAX_ORDER)
        count = rng.randint(1, BATCH_MAX)
        yield order, count, [random_count(rng, m) for m in range(MAX_ORDER)]


def check_plan_outputs(dut, order: int, count: int, counts: list[int]) -> bool:
    expected = plan_model(order, count, counts)
    label = f"order {order} count {count} counts {counts}"
    take = unpack(read(dut.o_take), COUNT_W, ORDERS_MAX)

    assert read(dut.o_fits) == int(expected.fits), label
    assert read(dut.o_plan_order) == order, label
    assert read(dut.o_plan_count) == count, label
    if not expected.fits:
        assert take == [0] * ORDERS_MAX, label
        assert read(dut.o_read_top) == MAX_ORDER - 1, label
        assert read(dut.o_src_order) == order, label
        assert read(dut.o_tail_mask) == 0, label
        assert read(dut.o_read_mask) == 0, label
        return False

    assert take == expected.take + [0] * (ORDERS_MAX - MAX_ORDER), f"{label} take {take}"
    assert read(dut.o_src_order) == expected.src_order, label
    assert read(dut.o_src_used) == expected.src_used, label
    assert read(dut.o_read_top) == expected.src_order, label

    # The tails of the abstract run sit where 2^n - used has its set bits
    span = expected.src_order - order
    unused = (1 << span) - expected.src_used
    for m in range(MAX_ORDER):
        bit = (unused >> (m - order)) & 1 if order <= m < expected.src_order else 0
        assert expected.tails[m] == bit, label

    # The planner's own masks, against the abstract run
    tail_mask = read(dut.o_tail_mask)
    read_mask = read(dut.o_read_mask)
    for m in range(MAX_ORDER):
        assert (tail_mask >> m) & 1 == int(expected.tails[m] > 0), f"{label} tail mask {tail_mask:b}"
        assert (read_mask >> m) & 1 == int(order <= m <= expected.src_order), f"{label} read mask {read_mask:b}"
    return True


async def reset(dut) -> None:
    dut.i_rst_n.value = 0
    dut.i_fire.value = 0
    dut.i_op_code.value = OP_ALLOC
    dut.i_stream.value = 0
    dut.i_slot.value = 0
    drive_counts(dut, 0, 1, [0] * MAX_ORDER)
    dut.i_queue_block.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


@cocotb.test()
async def plan_vectors(dut):
    """Planner against N single allocations on abstract counts."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    await reset(dut)
    rng = random.Random(SEED)
    checked = 0
    fitted = 0
    sources = set()
    vectors = list(corner_vectors())
    vectors += list(exact_vectors(rng, 3000))
    vectors += list(random_vectors(rng, 6000))
    for order, count, counts in vectors:
        drive_counts(dut, order, count, counts)
        await Timer(1, unit="ps")
        if check_plan_outputs(dut, order, count, counts):
            fitted += 1
            sources.add(read(dut.o_src_order) - order)
        checked += 1
    dut._log.info(
        "%d plans checked, %d fit, source distances seen %s", checked, fitted, sorted(sources)
    )
    assert fitted > checked // 4
    assert sources == set(range(MAX_ORDER))


def random_queues(rng: random.Random, counts: list[int]) -> list[list[int]]:
    """Queue registers of every map: the valid entries ascending, the rest junk."""
    queues = []
    for m, free in enumerate(counts):
        limit = NUM_PAGES >> m
        valid = min(free, QUEUE_DEPTH)
        entries = sorted(rng.sample(range(limit), valid))
        entries += [rng.randrange(1 << PAGE_W) for _ in range(QUEUE_DEPTH - valid)]
        queues.append(entries)
    return queues


def fitting_counts(rng: random.Random, order: int, count: int) -> list[int]:
    counts = [random_count(rng, m) for m in range(MAX_ORDER)]
    if rng.random() < 0.8 and capacity(counts, order) < count:
        source = rng.randrange(order, MAX_ORDER)
        counts[source] = max(counts[source], (count + (1 << (source - order)) - 1) >> (source - order))
    return counts


class Request:
    def __init__(self, rng: random.Random, index: int, layout: tuple | None = None):
        if layout is None:
            self.op = OP_ALLOC if rng.random() < 0.3 else OP_BATCH
            self.order = rng.randrange(MAX_ORDER)
            self.count = 1 if self.op == OP_ALLOC else rng.randint(1, BATCH_MAX)
            self.counts = fitting_counts(rng, self.order, self.count)
        else:
            self.order, self.count, self.counts = layout
            self.op = OP_ALLOC if self.count == 1 else OP_BATCH
        self.stream = index % 8
        self.slot = rng.randrange(4)
        self.queues = random_queues(rng, self.counts)
        self.plan = plan_model(self.order, self.count, self.counts)
        self.split: Split | None = None
        if self.plan.fits:
            valid = [q[: min(c, QUEUE_DEPTH)] for q, c in zip(self.queues, self.counts)]
            self.split = split_model(self.order, self.count, valid)
            # The two models are written apart, so they check each other
            assert self.split.popped == self.plan.take


def check_x1(dut, request: Request | None) -> None:
    pops = unpack(read(dut.o_pop_n), COUNT_W, MAX_ORDER)
    tail_valid = read(dut.o_tail_valid)
    tail_block = unpack(read(dut.o_tail_block), PAGE_W, MAX_ORDER)
    if request is None or request.split is None:
        assert pops == [0] * MAX_ORDER
        assert tail_valid == 0
        return
    label = f"order {request.order} count {request.count} counts {request.counts}"
    assert pops == request.split.popped, f"{label} pops {pops}"
    for m in range(MAX_ORDER):
        expected = request.split.tails[m]
        assert (tail_valid >> m) & 1 == int(expected is not None), f"{label} tail order {m}"
        if expected is not None:
            assert tail_block[m] == expected, f"{label} tail order {m}"


def check_x2(dut, request: Request | None) -> None:
    if request is None:
        assert read(dut.o_rsp_valid) == 0
        assert read(dut.o_mark_valid) == 0
        return
    label = f"order {request.order} count {request.count} counts {request.counts}"
    pages = unpack(read(dut.o_rsp_page), PAGE_W, BATCH_MAX)
    blocks = unpack(read(dut.o_mark_block), PAGE_W, BATCH_MAX)
    assert read(dut.o_rsp_valid) == 1, label
    assert read(dut.o_rsp_stream) == request.stream, label
    assert read(dut.o_rsp_slot) == request.slot, label
    if request.split is None:
        assert read(dut.o_rsp_status) == ST_NO_SPACE, label
        assert read(dut.o_rsp_count) == 0, label
        assert pages == [0] * BATCH_MAX, label
        assert read(dut.o_mark_valid) == 0, label
        return
    expected = request.split.pages + [0] * (BATCH_MAX - request.count)
    assert read(dut.o_rsp_status) == ST_OK, label
    assert read(dut.o_rsp_count) == request.count, label
    assert pages == expected, f"{label} pages {pages} expected {expected}"
    assert read(dut.o_mark_valid) == 1, label
    assert read(dut.o_mark_order) == request.order, label
    assert read(dut.o_mark_mask) == (1 << request.count) - 1, label
    assert blocks == [page >> request.order for page in expected], label


@cocotb.test()
async def engine_stream(dut):
    """Engine pops, tails, marks and responses, back to back with gaps."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    await reset(dut)
    rng = random.Random(SEED + 1)
    requests = [Request(rng, index) if rng.random() < 0.8 else None for index in range(3000)]
    fired = [request for request in requests if request is not None]
    done = await run_requests(dut, requests)
    assert done == len(fired)
    no_space = sum(request.split is None for request in fired)
    splits = sum(request.split is not None and request.plan.src_order != request.order for request in fired)
    dut._log.info("%d responses checked, %d NO_SPACE, %d with a split", done, no_space, splits)
    assert no_space > 0
    assert splits > done // 4


def source_layouts(rng: random.Random):
    """Batches whose last block comes from every source order and queue index.

    Orders k+1 to j-1 are left empty, so the plan takes ceil(N / 2^(j-k))
    blocks at j, after up to 15 blocks at k, and the last popped block sits at
    every index that order j can give.
    """
    for order in range(MAX_ORDER):
        for source in range(order, MAX_ORDER):
            distance = source - order
            for count in range(1, BATCH_MAX + 1):
                own = rng.choice([0, 0, rng.randrange(count)]) if distance else 0
                counts = [0] * MAX_ORDER
                counts[order] = own
                need = count - own
                counts[source] += (need + (1 << distance) - 1) >> distance
                counts[source] = min(counts[source] + rng.choice([0, 0, 3]), NUM_PAGES >> source)
                for higher in range(source + 1, MAX_ORDER):
                    if rng.random() < 0.3:
                        counts[higher] = rng.randint(1, 4)
                yield order, count, counts


async def run_requests(dut, requests: list[Request | None]) -> int:
    """Fire the requests back to back and check X1 and X2 of each against the models."""
    x1: Request | None = None
    x2: Request | None = None
    done = 0
    for request in requests + [None, None]:
        await FallingEdge(dut.i_clk)
        dut.i_fire.value = int(request is not None)
        if request is not None:
            dut.i_op_code.value = request.op
            dut.i_stream.value = request.stream
            dut.i_slot.value = request.slot
            drive_counts(dut, request.order, request.count, request.counts)
        if x1 is not None:
            dut.i_queue_block.value = pack([b for q in x1.queues for b in q], PAGE_W)
        await Timer(1, unit="ps")
        check_x1(dut, x1)
        check_x2(dut, x2)
        done += int(x2 is not None)
        x2, x1 = x1, request
    return done


@cocotb.test()
async def engine_sources(dut):
    """Last popped block at every source order and queue index, back to back."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    await reset(dut)
    rng = random.Random(SEED + 3)
    requests = [Request(rng, index, layout) for index, layout in enumerate(source_layouts(rng))]
    seen = set()
    for request in requests:
        assert request.plan.fits
        index = request.plan.take[request.plan.src_order] - 1
        seen.add((request.plan.src_order - request.order, index))
    done = await run_requests(dut, requests)
    assert done == len(requests)
    # Every distance d can end on each of its first 16 >> d indices, and d >= 4 on index 0
    expected = {(d, i) for d in range(MAX_ORDER) for i in range(max(BATCH_MAX >> d, 1))}
    assert seen == expected, sorted(expected - seen)
    dut._log.info("%d batches checked over %d source positions", done, len(seen))


@cocotb.test()
async def engine_reset(dut):
    """A reset in X1 leaves no pops, marks or response behind."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    await reset(dut)
    rng = random.Random(SEED + 2)
    request = Request(rng, 0)
    while request.split is None:
        request = Request(rng, 0)
    await FallingEdge(dut.i_clk)
    dut.i_fire.value = 1
    drive_counts(dut, request.order, request.count, request.counts)
    dut.i_op_code.value = request.op
    await FallingEdge(dut.i_clk)
    dut.i_fire.value = 0
    dut.i_queue_block.value = pack([b for q in request.queues for b in q], PAGE_W)
    await Timer(1, unit="ps")
    check_x1(dut, request)
    dut.i_rst_n.value = 0
    for _ in range(2):
        await FallingEdge(dut.i_clk)
        check_x1(dut, None)
        check_x2(dut, None)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)
    check_x1(dut, None)
    check_x2(dut, None)
