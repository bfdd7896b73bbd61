"""Unit tests of the response entries, checked every cycle against the cycle model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rsp_model import (
    DONE,
    FREE,
    PIPE,
    RES_DONE,
    RES_UNISSUED,
    RES_WAIT,
    ST_BUS_ERROR,
    ST_NOT_MAPPED,
    ST_OK,
    ST_RANGE,
    ST_SEQ_OFF,
    UNISSUED,
    WAIT,
    Inputs,
    RspModel,
)

# Harness parameters of tb_xlate_rsp
NUM_PORTS = 3
TAG_W = 6
NUM_MSHR = 4
RSP_DEPTH = 6

STATUS_W = 3
PAGE_W = 20

# A lookup is resolved 3 edges after its pick
RESOLVE_EDGES = 3


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def as_int(signal):
    """Integer value of a signal, or None while any bit is unknown."""
    try:
        return int(signal.value)
    except ValueError:
        return None


def entry_word(mapped, page):
    return (mapped << 31) | (page & ((1 << PAGE_W) - 1))


def pair_data(even, odd):
    return entry_word(*even) | (entry_word(*odd) << 32)


class Bench:
    """Drives the writers of every cycle and compares the unit with the model.

    ``edge`` counts rising edges. The inputs of the cycle that ends at edge n
    are applied at n, and the outputs checked in that cycle are those that
    edge n samples.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RspModel(NUM_PORTS, RSP_DEPTH)
        self.edge = 0
        self.taken = []  # (edge, port, Shown)
        # First edge that sampled each response valid, in response order per port
        self.valid_from = [[] for _ in range(NUM_PORTS)]
        self.new_show = [True] * NUM_PORTS
        self.errors = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        self.drive(Inputs(ready=[0] * NUM_PORTS, rst=True))
        for _ in range(3):
            await RisingEdge(self.dut.i_clk)
        self.model.reset()
        await FallingEdge(self.dut.i_clk)
        self.edge = 3

    def drive(self, inputs):
        dut = self.dut
        dut.i_rst_n.value = 0 if inputs.rst else 1

        take = inputs.take
        dut.i_take_valid.value = int(take is not None)
        port, entry, tag, half, epoch = take if take else (0, 0, 0, 0, 0)
        dut.i_take_port.value = port
        dut.i_take_entry.value = entry
        dut.i_take_tag.value = tag
        dut.i_take_half.value = half
        dut.i_take_epoch.value = epoch

        resolve = inputs.resolve
        dut.i_resolve_valid.value = int(resolve is not None)
        port, entry, kind, status, page, mshr = resolve if resolve else (0, 0, 0, 0, 0, 0)
        dut.i_resolve_port.value = port
        dut.i_resolve_entry.value = entry
        dut.i_resolve_kind.value = kind
        dut.i_resolve_status.value = status
        dut.i_resolve_page.value = page
        dut.i_resolve_mshr.value = mshr

        bcast = inputs.bcast
        dut.i_bcast_valid.value = int(bcast is not None)
        mshr, error, data = bcast if bcast else (0, 0, 0)
        dut.i_bcast_mshr.value = mshr
        dut.i_bcast_error.value = error
        dut.i_bcast_data.value = data

        mask = 0
        for port, entry in inputs.attach:
            mask |= 1 << (port * RSP_DEPTH + entry)
        dut.i_attach.value = mask
        dut.i_attach_mshr.value = inputs.attach_mshr

        dut.i_lr_ready.value = sum(int(bool(r)) << p for p, r in enumerate(inputs.ready))

    def fail(self, text):
        self.errors += 1
        self.dut._log.error(f"edge {self.edge + 1}: {text}")
        assert self.errors < 10, "too many mismatches"

    def check_registers(self):
        """Registered outputs of the cycle against the model, before this cycle's inputs."""
        dut = self.dut
        model = self.model
        valid = as_int(dut.o_lr_valid)
        tags = as_int(dut.o_lr_tag)
        statuses = as_int(dut.o_lr_status)
        pages = as_int(dut.o_lr_page)
        free = as_int(dut.o_entry_free)
        pending = as_int(dut.o_pending)
        if valid is None or free is None or pending is None:
            self.fail("a control output is unknown")
            return
        for p in range(NUM_PORTS):
            shown = model.shown[p]
            if ((valid >> p) & 1) != int(shown is not None):
                self.fail(f"port {p} valid {(valid >> p) & 1}, model shows {shown}")
                continue
            if shown is None:
                continue
            got = (
                None if tags is None else field(tags, p, TAG_W),
                None if statuses is None else field(statuses, p, STATUS_W),
                None if pages is None else field(pages, p, PAGE_W),
            )
            if got != (shown.tag, shown.status, shown.page):
                self.fail(f"port {p} shows tag/status/page {got}, model {shown}")
            if self.new_show[p]:
                self.valid_from[p].append(self.edge + 1)
                self.new_show[p] = False
        for p in range(NUM_PORTS):
            for e in range(RSP_DEPTH):
                if ((free >> (p * RSP_DEPTH + e)) & 1) != int(model.free(p, e)):
                    self.fail(f"port {p} entry {e} free flag {(free >> (p * RSP_DEPTH + e)) & 1}")
        if pending != int(model.pending()):
            self.fail(f"pending {pending}, model {model.pending()}")

    def check_handshakes(self, inputs):
        """Combinational handshake outputs, after this cycle's ready."""
        hs = as_int(self.dut.o_hs)
        epochs = as_int(self.dut.o_hs_epoch)
        want = self.model.handshakes(inputs.ready)
        for p in range(NUM_PORTS):
            if hs is None or ((hs >> p) & 1) != int(want[p]):
                self.fail(f"port {p} handshake {hs}, model {want[p]}")
            elif want[p] and (epochs is None or ((epochs >> p) & 1) != self.model.shown[p].epoch):
                self.fail(f"port {p} handshake epoch {epochs}, model {self.model.shown[p].epoch}")

    async def cycle(self, inputs):
        """Checks the cycle's outputs, applies inputs at its closing edge and steps the model."""
        if inputs.ready is None:
            inputs.ready = [1] * NUM_PORTS
        if not inputs.rst:
            self.check_registers()
        self.drive(inputs)
        await ReadOnly()
        if not inputs.rst:
            self.check_handshakes(inputs)
        await RisingEdge(self.dut.i_clk)
        self.edge += 1
        for port, shown in self.model.step(inputs):
            self.taken.append((self.edge, port, shown))
            self.new_show[port] = True
        if inputs.rst:
            self.new_show = [True] * NUM_PORTS
        await FallingEdge(self.dut.i_clk)

    def lowest_free(self, port):
        """Lowest free entry of a port as the unit's registered flags give it, as the pick takes it."""
        free = int(self.dut.o_entry_free.value)
        for e in range(RSP_DEPTH):
            if (free >> (port * RSP_DEPTH + e)) & 1:
                return e
        return None


class Traffic:
    """Legal random writers: takes, resolves 3 edges later, beats, attaches and ready."""

    def __init__(self, bench, take_rate, ready_rate, tags_per_port):
        self.bench = bench
        self.rng = bench.rng
        self.take_rate = take_rate
        self.ready_rate = ready_rate
        self.in_flight = {}  # edge -> (port, entry)
        self.next_tag = [0] * NUM_PORTS
        self.tags_per_port = tags_per_port
        self.live_tags = [set() for _ in range(NUM_PORTS)]

    def make(self, takes=True):
        bench = self.bench
        model = bench.model
        rng = self.rng
        edge = bench.edge + 1
        inputs = Inputs(ready=[int(rng.random() < r) for r in self.ready_rate])

        # Retire tags whose responses were taken
        for _, port, shown in bench.taken:
            self.live_tags[port].discard(shown.tag)
        bench.taken.clear()

        if takes and rng.random() < self.take_rate:
            ports = [
                p
                for p in range(NUM_PORTS)
                if any(model.free(p, e) for e in range(RSP_DEPTH)) and len(self.live_tags[p]) < self.tags_per_port
            ]
            if ports:
                port = rng.choice(ports)
                free = [e for e in range(RSP_DEPTH) if model.free(port, e)]
                entry = free[0] if rng.random() < 0.7 else rng.choice(free)
                tag = self.next_tag[port]
                while tag in self.live_tags[port]:
                    tag = (tag + 1) % (1 << TAG_W)
                self.next_tag[port] = (tag + 1) % (1 << TAG_W)
                self.live_tags[port].add(tag)
                inputs.take = (port, entry, tag, rng.randrange(2), rng.randrange(2))
                self.in_flight[edge + RESOLVE_EDGES] = (port, entry)

        if edge in self.in_flight:
            port, entry = self.in_flight.pop(edge)
            draw = rng.random()
            page = rng.randrange(1 << PAGE_W)
            if draw < 0.45:
                status = rng.choice([ST_OK, ST_OK, ST_OK, ST_NOT_MAPPED, ST_RANGE, ST_SEQ_OFF, ST_BUS_ERROR])
                inputs.resolve = (port, entry, RES_DONE, status, page, rng.randrange(NUM_MSHR))
            elif draw < 0.8:
                inputs.resolve = (port, entry, RES_WAIT, rng.randrange(1 << STATUS_W), page, rng.randrange(NUM_MSHR))
            else:
                inputs.resolve = (port, entry, RES_UNISSUED, rng.randrange(1 << STATUS_W), page, rng.randrange(NUM_MSHR))

        waiting = {model.entries[p][e].mshr for p, e in model.states(WAIT)}
        if rng.random() < 0.35:
            if waiting and rng.random() < 0.85:
                mshr = rng.choice(sorted(waiting))
            else:
                mshr = rng.randrange(NUM_MSHR)
            even = (int(rng.random() < 0.8), rng.randrange(1 << PAGE_W))
            odd = (int(rng.random() < 0.8), rng.randrange(1 << PAGE_W))
            data = pair_data(even, odd) | (rng.randrange(1 << 11) << 20) | (rng.randrange(1 << 11) << 52)
            inputs.bcast = (mshr, int(rng.random() < 0.1), data)

        unissued = model.states(UNISSUED)
        if unissued and rng.random() < 0.3:
            inputs.attach = {x for x in unissued if rng.random() < 0.6} or {unissued[0]}
            inputs.attach_mshr = rng.randrange(NUM_MSHR)
        return inputs

    def quiet(self):
        return not self.in_flight and not any(self.bench.model.entries[p][e].state != FREE for p in range(NUM_PORTS) for e in range(RSP_DEPTH))


async def drain(bench, traffic, limit=400):
    """Runs without takes until every entry is free again."""
    traffic.ready_rate = [1.0] * NUM_PORTS
    for _ in range(limit):
        if traffic.quiet():
            return
        await bench.cycle(traffic.make(takes=False))
    assert False, f"entries still in use after {limit} cycles without takes"


@cocotb.test()
async def test_hit_rate_one_port(dut):
    """One port with 6 entries takes a lookup at every edge, and each answer is valid 5 edges after its pick."""
    bench = Bench(dut)
    await bench.start()
    resolves = {}
    picks = []
    stalls = 0
    for n in range(120):
        edge = bench.edge + 1
        inputs = Inputs(ready=[1] * NUM_PORTS)
        if n < 100:
            entry = bench.lowest_free(0)
            if entry is None:
                stalls += 1
            else:
                tag = n % (1 << TAG_W)
                inputs.take = (0, entry, tag, 0, 0)
                resolves[edge + RESOLVE_EDGES] = (0, entry, RES_DONE, ST_OK, 0x100 + n, 0)
                picks.append(edge)
        if edge in resolves:
            inputs.resolve = resolves.pop(edge)
        await bench.cycle(inputs)
    assert bench.errors == 0
    assert stalls == 0, f"{stalls} picks found no free entry"
    assert len(bench.taken) == 100
    # Pick at a+1 and valid at a+6, with the handshake at that edge
    # Answers leave in pick order here, because every lookup is a hit
    for (edge, _, shown), valid, pick in zip(bench.taken, bench.valid_from[0], picks):
        assert shown.page == 0x100 + picks.index(pick)
        assert edge == valid, f"tag {shown.tag} valid from {valid}, taken at {edge}"
        assert edge - pick == 5, f"tag {shown.tag} picked at {pick}, taken at {edge}"
    edges = [edge for edge, _, _ in bench.taken]
    assert edges == list(range(edges[0], edges[0] + 100)), "a cycle without a response"


@cocotb.test()
async def test_beat_completes_waiting_entries(dut):
    """A beat completes every entry waiting on its MSHR, each with its half, and they are valid 2 edges later."""
    bench = Bench(dut)
    await bench.start()
    # Port 0 entries 0 and 1 wait on MSHR 2 for halves 0 and 1, port 1 entry 0 on MSHR 2
    # for half 1, port 2 entry 0 on MSHR 1
    plan = [(0, 0, 10, 0, 2), (0, 1, 11, 1, 2), (1, 0, 12, 1, 2), (2, 0, 13, 0, 1)]
    for port, entry, tag, half, _ in plan:
        await bench.cycle(Inputs(take=(port, entry, tag, half, 1)))
    for port, entry, _, _, mshr in plan:
        await bench.cycle(Inputs(resolve=(port, entry, RES_WAIT, 0, 0, mshr)))
    for _ in range(3):
        await bench.cycle(Inputs())
    assert not any(bench.model.shown)

    data = pair_data((1, 0x12345), (0, 0x54321))
    await bench.cycle(Inputs(bcast=(2, 0, data)))
    beat_edge = bench.edge
    for _ in range(4):
        await bench.cycle(Inputs())
    await bench.cycle(Inputs(bcast=(1, 1, data)))
    error_edge = bench.edge
    for _ in range(4):
        await bench.cycle(Inputs())
    assert bench.errors == 0

    answers = {shown.tag: (edge, port, shown.status, shown.page) for edge, port, shown in bench.taken}
    assert answers[10] == (beat_edge + 2, 0, ST_OK, 0x12345)
    assert answers[11] == (beat_edge + 3, 0, ST_NOT_MAPPED, 0)
    assert answers[12] == (beat_edge + 2, 1, ST_NOT_MAPPED, 0)
    assert answers[13] == (error_edge + 2, 2, ST_BUS_ERROR, 0)


@cocotb.test()
async def test_oldest_pick_first(dut):
    """Completed answers leave in pick order, and none waits for an older pick that has not completed."""
    bench = Bench(dut)
    await bench.start()
    # A, B, C picked in that order on port 0. A waits on MSHR 0, B on MSHR 1 and C completes
    # at once with ready low.
    stall = [0, 1, 1]
    await bench.cycle(Inputs(take=(0, 3, 1, 0, 0), ready=stall))
    await bench.cycle(Inputs(take=(0, 1, 2, 0, 0), ready=stall))
    await bench.cycle(Inputs(take=(0, 4, 3, 0, 0), ready=stall))
    await bench.cycle(Inputs(resolve=(0, 3, RES_WAIT, 0, 0, 0), ready=stall))
    await bench.cycle(Inputs(resolve=(0, 1, RES_UNISSUED, 0, 0, 0), ready=stall))
    await bench.cycle(Inputs(resolve=(0, 4, RES_DONE, ST_SEQ_OFF, 0x77, 0), ready=stall))
    await bench.cycle(Inputs(attach={(0, 1)}, attach_mshr=1, ready=stall))

    # C is shown, then B and A complete while C waits, B first
    await bench.cycle(Inputs(ready=stall))
    await bench.cycle(Inputs(bcast=(1, 0, pair_data((1, 0x222), (1, 0x333))), ready=stall))
    await bench.cycle(Inputs(bcast=(0, 0, pair_data((1, 0x111), (1, 0x444))), ready=stall))
    for _ in range(3):
        await bench.cycle(Inputs(ready=stall))
    assert bench.model.shown[0].tag == 3
    for _ in range(5):
        await bench.cycle(Inputs())
    assert bench.errors == 0
    order = [(shown.tag, shown.status, shown.page) for _, _, shown in bench.taken]
    assert order == [(3, ST_SEQ_OFF, 0), (1, ST_OK, 0x111), (2, ST_OK, 0x222)], order
    edges = [edge for edge, _, _ in bench.taken]
    assert edges[1] == edges[0] + 1 and edges[2] == edges[1] + 1


@cocotb.test()
async def test_entry_free_after_handshake(dut):
    """An entry reads free from the cycle after its handshake, and a pick at that edge takes it."""
    bench = Bench(dut)
    await bench.start()
    for e in range(RSP_DEPTH):
        await bench.cycle(Inputs(take=(1, e, e, 0, 0), ready=[1, 0, 1]))
    for e in range(RSP_DEPTH):
        await bench.cycle(Inputs(resolve=(1, e, RES_DONE, ST_RANGE, 5, 0), ready=[1, 0, 1]))
    await bench.cycle(Inputs(ready=[1, 0, 1]))
    assert bench.lowest_free(1) is None
    await bench.cycle(Inputs(ready=[1, 1, 1]))
    hs_edge = bench.edge
    assert bench.lowest_free(1) == 0
    await bench.cycle(Inputs(take=(1, 0, 40, 1, 1), ready=[1, 0, 1]))
    assert bench.edge == hs_edge + 1
    for _ in range(RESOLVE_EDGES - 1):
        await bench.cycle(Inputs())
    await bench.cycle(Inputs(resolve=(1, 0, RES_DONE, ST_OK, 0x9ABC, 0)))
    await drain(bench, Traffic(bench, 0.0, [1.0] * NUM_PORTS, 8))
    assert bench.errors == 0


async def random_run(dut, seed, phases):
    bench = Bench(dut, seed)
    await bench.start()
    traffic = Traffic(bench, 0.9, [1.0] * NUM_PORTS, 1 << TAG_W)
    responses = 0
    for take_rate, ready_rate, cycles, reset_at in phases:
        traffic.take_rate = take_rate
        traffic.ready_rate = ready_rate
        for n in range(cycles):
            inputs = traffic.make()
            if n == reset_at:
                inputs = Inputs(ready=inputs.ready, rst=True)
                traffic.in_flight.clear()
                traffic.live_tags = [set() for _ in range(NUM_PORTS)]
            await bench.cycle(inputs)
            responses += len(bench.taken)
    await drain(bench, traffic)
    assert bench.errors == 0
    return responses


@cocotb.test()
async def test_random_traffic(dut):
    """Random takes, resolves, beats, attaches and backpressure, with a reset under traffic."""
    phases = [
        (0.9, [1.0, 1.0, 1.0], 600, None),
        (0.9, [0.5, 0.9, 0.2], 800, None),
        (1.0, [0.0, 1.0, 0.7], 400, None),
        (0.8, [0.6, 0.6, 0.6], 400, 150),
        (0.7, [1.0, 0.3, 1.0], 600, None),
    ]
    responses = await random_run(dut, 11, phases)
    dut._log.info(f"{responses} responses checked")
    assert responses > 1000
