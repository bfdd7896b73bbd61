"""Resets alone, under traffic and at every age of a request inside."""

from __future__ import annotations

from collections import Counter
from typing import Callable, Optional

import pytest

import tkv_cover
from tkv_apb import RegisterPort, Transfer
from tkv_env import (
    ADDR_STATUS,
    BATCH_MAX,
    COUNT_W,
    OP_W,
    ORDER_W,
    REQ_PAGE_W,
    STATUS_INIT_BUSY,
    Env,
    Request,
    Ticket,
    mask,
    tkv_test,
)
from tkv_helpers import (
    BACKPRESSURE,
    KINDS,
    RESET_LENGTHS,
    PortWatch,
    check_fresh_pool,
    follow_reset,
    lane,
    make_region,
    mid_cycle,
    prepare,
    pull_reset,
    quiet_engine,
    run_traffic,
    timeline,
    usable_region,
)
from tkv_model import Op, Status
from tkv_targets import ALLOC_BOUND, free_bound
from tkv_traffic import LeafWordBatches, RandomTraffic, drain_pool, leaf_word_pool

# Traffic searched for a request with a given age inside
AGE_SEARCH_PAGES = 1 << 13
AGE_SEARCH_ROUNDS = 40
AGE_TRIES = 6


@tkv_test()
async def test_reset_under_traffic(dut):
    env = await Env.create(dut, seed=42, budget=40 * 1000 + 30 * 1500, name="reset under traffic")
    ops = env.build.random_ops // 2

    for round_index, cut in enumerate((150, 401, 77)[: env.build.reset_rounds]):
        env.set_gaps(0, 2)
        env.set_backpressure(BACKPRESSURE[: env.streams])
        traffic = RandomTraffic(env, ops, seed=420 + round_index)
        traffic.start()
        await env.cycles(cut)
        in_flight = env.scoreboard.outstanding()
        presented = sum(d.current is not None for d in env.drivers)
        dut._log.info("reset at cycle %d with %d responses outstanding and %d requests presented", env.cycle, in_flight, presented)
        traffic.stop()
        await env.reset(cycles=3 + round_index)
        if not env.model.is_initial():
            env.fail("the model was not rebuilt by the reset")
        await env.check_params()
        await env.check_free_counts()

    env.set_backpressure(BACKPRESSURE[: env.streams])
    await run_traffic(env, ops, seed=429)
    env.set_backpressure([1.0] * env.streams)
    await env.free_all()
    await env.finish()


@tkv_test()
async def test_reset_at_every_age(dut):
    """A free that merges back to its initial block, an allocation and two full
    batches back to back, with a reset at every cycle after the free's
    acceptance up to its latency bound. Then resets in a burst of merging
    frees on every stream, and under batches over scattered blocks once a
    request has been inside for each longer age."""
    env = await Env.create(dut, seed=44, budget=120_000, name="reset at every age")
    build = env.build
    for age in range(free_bound(build.max_order)):
        block = await env.do(Request(Op.ALLOC, order=0))
        env.expect(block, Status.OK)
        free = env.send(Request(Op.FREE, order=0, page=block.pages[0], gap=0), 0)
        env.send(Request(Op.ALLOC, order=0, gap=0), 1 % env.streams)
        env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 2 % env.streams)
        env.send(Request(Op.BATCH, order=0, count=BATCH_MAX, gap=0), 3 % env.streams)
        while free.accept_cycle is None:
            await env.cycles(1)
        await env.cycles(age)
        in_flight = env.scoreboard.outstanding()
        await env.reset(cycles=2)
        dut._log.info("reset %d cycles after the free's acceptance edge with %d responses outstanding", age, in_flight)
        if not env.model.is_initial():
            env.fail("the model was not rebuilt by the reset")
        await env.check_free_counts()

    span = max(256, 1 << (build.max_order - 1))
    for cut in (16, 48, 96):
        await drain_pool(env)
        base = usable_region(env, span)
        await make_region(env, base, span, 0)
        env.set_gaps(0, 0)
        frees = [env.send(Request(Op.FREE, order=0, page=page), index % env.streams) for index, page in enumerate(range(base, base + span))]
        while frees[0].accept_cycle is None:
            await env.cycles(1)
        await env.cycles(cut)
        in_flight = env.scoreboard.outstanding()
        await env.reset(cycles=2)
        dut._log.info("reset %d cycles into a burst of %d frees with %d responses outstanding", cut, span, in_flight)
        if not in_flight:
            env.fail("no free was in flight at the reset")
        if not env.model.is_initial():
            env.fail("the model was not rebuilt by the reset")
        await env.check_free_counts()

    # A reset as soon as some request has been inside for each longer age
    # in turn, under the batches and frees over one free page per leaf word
    # that give the longest latencies. A request seen inside may answer at
    # the reset edge itself, so an age is tried a few times. An age that
    # no request reaches ends the search, because a request at any older age
    # passed it first.
    age, tries = 8, 0
    while age < max(ALLOC_BOUND, free_bound(build.max_order)) - 1:
        await drain_pool(env)
        await leaf_word_pool(env, AGE_SEARCH_PAGES)
        batches = LeafWordBatches(env, AGE_SEARCH_ROUNDS)
        batches.start()
        found = None
        while found is None and env.busy():
            await env.cycles(1)
            for s, queue in enumerate(env.scoreboard.expected):
                if env.monitors[s].held is None and any(env.cycle - t.accept_cycle == age for t in queue):
                    found = s
        batches.stop()
        if found is None:
            dut._log.info("no request stayed inside for %d cycles, so no longer age was tried", age + 1)
            break
        point = f"in_flight_at_reset.{age}"
        before = tkv_cover.COVERAGE.hits[point]
        await env.reset(cycles=2)
        await env.check_free_counts()
        tries += 1
        if tkv_cover.COVERAGE.hits[point] > before or tries == AGE_TRIES:
            dut._log.info("reset at age %d after %d tries, %s", age, tries, "hit" if tkv_cover.COVERAGE.hits[point] > before else "not hit")
            age, tries = age + 1, 0
    await env.finish()


@tkv_test()
async def test_reset_under_full_traffic(dut):
    """Reset while every stream presents back to back and takes responses at once, then normal operation."""
    env = await Env.create(dut, seed=75, budget=200_000, name="reset under full traffic")
    ops = env.build.random_ops

    for round_index, cut in enumerate((97, 300)[: max(1, env.build.reset_rounds - 1)]):
        env.set_gaps(0, 0)
        env.set_backpressure([1.0] * env.streams)
        traffic = RandomTraffic(env, ops, seed=750 + round_index)
        traffic.start()
        await env.cycles(cut)
        presented = sum(d.current is not None for d in env.drivers)
        dut._log.info(
            "reset at cycle %d with %d responses outstanding and %d of %d streams presenting",
            env.cycle,
            env.scoreboard.outstanding(),
            presented,
            env.streams,
        )
        traffic.stop()
        await env.reset(cycles=2 + round_index)
        if not env.model.is_initial():
            env.fail("the model was not rebuilt by the reset")
        await env.check_free_counts()

    traffic = RandomTraffic(env, ops // 2, seed=759)
    traffic.start()
    await env.settle()
    traffic.stop()
    await env.check_free_counts()
    await env.free_all()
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

    # The pool after the last reset serves and takes back every order
    for order in range(build.max_order):
        env.send(Request(Op.ALLOC, order=order), lane(env, order))
    await env.settle()
    await env.free_all()
    await env.finish()

    if top_age < LONG_AGE:
        pytest.skip(
            f"not run on {build.name}: the burst's longest request is answered after {target.latency} cycles, "
            f"so no request stays inside {LONG_AGE + 2} cycles for a reset at a long age"
        )


ADDR_IRQ_STATUS = 0x010
ADDR_ERR_LEVEL = 0x020
ADDR_ERR_POP = 0x030


IRQ_ERROR = 1 << 0
IRQ_INIT_DONE = 1 << 3


# A read returns STATUS of its setup cycle, and the first one after a reset
# may start in the third cycle with i_rst_n high
FIRST_SETUP_AFTER_RELEASE = 2


def kind_of(ticket: Ticket) -> str:
    return {Op.ALLOC: "alloc", Op.FREE: "free", Op.BATCH: "batch"}.get(ticket.request.op, "reserved")


async def reset_on_acceptance(env: Env, wanted: Callable[[Ticket], bool], cycles: int, limit: int) -> Optional[Ticket]:
    """Reset in the cycle whose closing edge accepts a wanted request."""
    start = env.cycle
    while env.cycle - start < limit:
        await mid_cycle(env)
        history = env.scoreboard.history
        if history and history[-1].accept_cycle == env.cycle and wanted(history[-1]):
            pull_reset(env, cycles)
            return history[-1]
    return None


# Reset on an acceptance


@tkv_test()
async def test_reset_on_acceptance(dut):
    """A reset whose first edge is the edge that accepts an ALLOC, a FREE,
    a BATCH or a reserved operation, on an idle engine and under traffic on
    every stream, held for one to three cycles. Requests presented through
    the initialization must wait for its end, and the pool must then be the
    initial one under traffic."""
    env = await Env.create(dut, seed=701, budget=300_000, name="reset on acceptance")
    watch = PortWatch(env)
    made: Counter[str] = Counter()

    # Lone request on an idle engine
    for index, kind in enumerate(KINDS):
        cycles = RESET_LENGTHS[index % len(RESET_LENGTHS)]
        request = await prepare(env, kind)
        await quiet_engine(env)
        ticket = env.send(request, 0)
        hit = await reset_on_acceptance(env, lambda t, ticket=ticket: t is ticket, cycles, limit=200)
        if hit is None:
            env.fail(f"lone {request.describe()} was not accepted within 200 cycles")
        what = f"reset of {cycles} cycles on the acceptance of a lone {request.describe()} at cycle {hit.accept_cycle}"
        dut._log.info("%s", what)
        await follow_reset(env, watch, hit.accept_cycle, what)
        made[kind] += 1
        await check_fresh_pool(env, seed=7012 + index, ops=30)

    # Under traffic, on the acceptance of an answered OK request of each kind
    for index, kind in enumerate(KINDS[:3]):
        cycles = RESET_LENGTHS[(index + 1) % len(RESET_LENGTHS)]
        env.set_gaps(0, 0)
        traffic = RandomTraffic(env, 100_000, seed=7020 + index, error_rate=0.3 if kind == "reserved" else 0.04)
        traffic.start()
        await env.cycles(env.rng.randrange(30, 150))

        def wanted(ticket: Ticket, kind=kind) -> bool:
            return kind_of(ticket) == kind and (kind == "reserved" or ticket.expected_status == Status.OK)

        hit = await reset_on_acceptance(env, wanted, cycles, limit=3000)
        traffic.stop()
        if hit is None:
            env.fail(f"no {kind} request was accepted in 3000 cycles of traffic")
        in_flight = sum(len(queue) for _, queue in env.reset_in_flight)
        what = f"reset of {cycles} cycles on the acceptance of {hit.request.describe()} at cycle {hit.accept_cycle} under traffic"
        dut._log.info("%s, %d responses outstanding", what, in_flight)
        await follow_reset(env, watch, hit.accept_cycle, what)
        made[kind] += 1
        await check_fresh_pool(env, seed=7030 + index, ops=40)

    dut._log.info("resets on an acceptance by kind: %s", dict(made))
    await env.finish()


# Decode errors at the first reset edges


def force_request(env: Env, stream: int, request: Request) -> None:
    """Present a request on one stream in a reset cycle, in which the
    drivers present nothing, with every response ready high. The
    environment drives its own values again from the next falling edge."""
    build = env.build
    tag_w = build.tag_w
    env._write("i_req_valid", 1 << stream)
    env._write("i_req_tag", (request.tag & mask(tag_w)) << (tag_w * stream))
    env._write("i_req_op", (request.op & mask(OP_W)) << (OP_W * stream))
    env._write("i_req_order", (request.order & mask(ORDER_W)) << (ORDER_W * stream))
    env._write("i_req_count", (request.count & mask(COUNT_W)) << (COUNT_W * stream))
    env._write("i_req_page", (request.page & mask(REQ_PAGE_W)) << (REQ_PAGE_W * stream))
    env._write("i_rsp_ready", mask(build.num_streams))


@tkv_test()
async def test_reset_on_decode_error(dut):
    """A request with a reserved operation code accepted at the first edge
    with i_rst_n low, and a FREE with a page beyond the pool presented from
    the next cycle with every response ready high, for resets of one, two
    and three cycles. The stream keeps the FREE valid through the reset and
    the initialization, so it is accepted once after them and answered
    BAD_RANGE once. The reserved request is never answered, and after the
    initialization the error log is empty and no ERROR event is pending."""
    env = await Env.create(dut, seed=708, budget=100_000, name="reset on decode error")
    watch = PortWatch(env)

    for cycles in RESET_LENGTHS:
        await quiet_engine(env)
        ticket = env.send(Request(3, order=0, gap=0), 0)
        hit = await reset_on_acceptance(env, lambda t, ticket=ticket: t is ticket, cycles, limit=200)
        if hit is None:
            env.fail(f"a lone {ticket.request.describe()} was not accepted within 200 cycles")
        edge = hit.accept_cycle

        # The driver takes the FREE over with the same payload once i_rst_n is high
        beyond = env.send(Request(Op.FREE, order=0, page=env.build.num_pages + 5, gap=0), 0)
        while True:
            await mid_cycle(env)
            if not env.in_reset:
                break
            force_request(env, 0, beyond.request)
        what = f"reset of {cycles} cycles on the acceptance of {hit.request.describe()} at cycle {edge}, {beyond.request.describe()} presented after it"
        dut._log.info("%s", what)
        await follow_reset(env, watch, edge, what)
        if beyond.accept_cycle is None or beyond.accept_cycle <= env.init_last_busy:
            env.fail(f"{what}: the FREE was accepted at cycle {beyond.accept_cycle}, before the initialization ended")
        env.expect(beyond, Status.BAD_RANGE)
        level = await env.apb.read(ADDR_ERR_LEVEL)
        events = await env.apb.read(ADDR_IRQ_STATUS)
        if level != 1 or events != IRQ_INIT_DONE | IRQ_ERROR:
            env.fail(
                f"{what}: ERR_LEVEL reads {level} and IRQ_STATUS 0x{events:x}, while only the FREE answered BAD_RANGE "
                f"after the reset gives 1 and 0x{IRQ_INIT_DONE | IRQ_ERROR:x}"
            )
        if await env.apb.write_error(ADDR_ERR_POP, 1):
            env.fail(f"{what}: the write of ERR_POP returned PSLVERR")
        await env.free_all()
    await env.finish()


# Initialization time after short resets


@tkv_test()
async def test_reset_lengths_init_time(dut):
    """Resets of one, two and three cycles. STATUS reads placed in the third
    cycle with i_rst_n high and in the cycles around the fall of INIT_BUSY
    must show it 1 up to the cycle before the time of the interface and 0
    from that cycle on."""
    env = await Env.create(dut, seed=709, budget=100_000, name="reset lengths and initialization time")
    port = RegisterPort(env, 7091)
    checked = 0

    for cycles in RESET_LENGTHS:
        for probe in ("before", "at"):
            await quiet_engine(env)
            env.reset_done.clear()
            env.budget += env.init_budget()
            env.reset_cycles = cycles
            await env.reset_done.wait()
            env.raise_error()
            release = env.release_cycle
            figure, terms = env.init_figure(None)
            expected = [(FIRST_SETUP_AFTER_RELEASE, True)]
            if probe == "before":
                expected += [(figure - 1, True), (figure + 1, False)]
            else:
                expected += [(figure, False)]
            first = await port.run([Transfer(ADDR_STATUS)], at=release + FIRST_SETUP_AFTER_RELEASE + 1)
            later = await port.run([Transfer(ADDR_STATUS) for _ in expected[1:]], at=release + expected[1][0] + 1)
            seen = []
            for (offset, busy), transfer in zip(expected, list(first) + list(later)):
                setup = transfer.cycle - 1
                value = bool(transfer.value & STATUS_INIT_BUSY)
                seen.append(f"cycle {setup - release} after the release reads {int(value)}")
                if setup - release != offset:
                    env.fail(f"the STATUS read meant for cycle {offset} after the release had its setup in cycle {setup - release}")
                if value != busy:
                    env.fail(
                        f"reset of {cycles} cycles released at cycle {release}: STATUS.INIT_BUSY reads {int(value)} in cycle "
                        f"{offset} after the release, the interface gives {terms} = {figure} cycles"
                    )
                checked += 1
            dut._log.info("reset of %d cycles, %s: %s, against %d", cycles, probe, ", ".join(seen), figure)
            await env.wait_init()
            await env.check_free_counts()
    dut._log.info("%d placed STATUS reads matched the initialization time", checked)
    await env.finish()
