"""Top-level cocotb environment of the page allocator."""

from __future__ import annotations

import functools
import inspect
import os
import random
from collections import deque
from dataclasses import dataclass, field
from typing import Callable, Optional

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Lock, ReadOnly, RisingEdge

import tkv_cover
from overlap import format_overlap, overlap_shares, overlap_times
from tkv_config import Build, current, default_rsp_slots
from tkv_cover import PortCover
from tkv_model import BuddyModel, Op, Status
from tkv_reg_model import ID_VALUE
from tkv_targets import (
    ALLOC_BOUND,
    ANY,
    FIGURES,
    THROUGHPUT_FIGURES,
    Outcome,
    fairness_bound,
    format_value,
    free_bound,
    idle_drain_bound,
    judge,
    known_miss,
    record,
)

# Field widths at the ports
OP_W = 2
ORDER_W = 4
COUNT_W = 5
REQ_PAGE_W = 32
STATUS_W = 3
RSP_PAGE_W = 20
BATCH_MAX = 16

# Register map
ADDR_ID = 0x000
ADDR_PARAMS = 0x004
ADDR_STATUS = 0x008
ADDR_WMARK_STATUS = 0x018
ADDR_FREE = 0x100
STATUS_INIT_BUSY = 1 << 0
STATUS_IDLE = 1 << 1

CLOCK_PERIOD_NS = 2

# Outputs that must be known once the reset has reached the logic. The
# handshake outputs are gated by the registered reset one cycle earlier.
CONTROL_OUTPUTS = ("o_req_ready", "o_rsp_valid", "o_irq", "o_pready", "o_pslverr")
HANDSHAKE_OUTPUTS = ("o_req_ready", "o_rsp_valid")
RESET_SETTLE_CYCLES = 3
APB_AFTER_RESET_CYCLES = 2

# A stream with work outstanding that sees no acceptance or response for
# this long is taken as hung.
HANG_CYCLES = 4000

# Initialization time of the interface: the clear, two cycles per step of
# the walk, and the fixed cycles around them after reset and after a REINIT
INIT_STEP_CYCLES = 2
INIT_RESET_CYCLES = 17
INIT_REINIT_CYCLES = 20


def init_clear_cycles(num_pages: int) -> int:
    """Rows of the deepest RAM, the order-0 leaves, plus one from 2^18 pages."""
    return min(num_pages // 64, 128) + (1 if num_pages >= 1 << 18 else 0)


def init_walk(model: BuddyModel) -> tuple[int, int]:
    """Blocks and jumps of the initializer's walk over the model's ranges.
    A reserved page jumps to the end of the lowest-numbered range that holds
    it, so overlapping ranges cost one jump each."""
    pages = model.num_pages
    spans = [(base, min(base + count, pages)) for base, count in model.reserved_entries if count and base < pages]
    page = blocks = jumps = 0
    while page < pages:
        holding = [end for start, end in spans if start <= page < end]
        if holding:
            page = holding[0]
            jumps += 1
            continue
        order = model.max_order - 1
        while order and (page % (1 << order) or any(page < start < page + (1 << order) for start, _ in spans)):
            order -= 1
        page += 1 << order
        blocks += 1
    return blocks, jumps


ALLOCATING = (Op.ALLOC, Op.BATCH)

# Answered at acceptance, with the response written by the accepting edge
DECODE_ERRORS = (Status.BAD_REQUEST, Status.BAD_RANGE, Status.MISALIGNED)

# A batch accepted within this many cycles of an older batch of its order
# counts as following it
BATCH_FOLLOW_CYCLES = 64


class TestbenchError(AssertionError):
    pass


class TargetMiss(TestbenchError):
    pass


def tkv_test(not_run=None, **options):
    """cocotb test that knows its own name, for the figures it writes. A
    failure of a test listed with the figure "responses" is reported and
    does not fail the run. not_run takes the build and gives the reason why
    the test does not apply to it, or None. Such a test is reported as
    skipped, with the reason in the log."""

    def wrap(function):
        @functools.wraps(function)
        async def run(dut):
            test = function.__name__
            # pytest's skip is taken by cocotb also when a filter names the test
            reason = not_run(current()) if not_run is not None else None
            if reason is not None:
                dut._log.warning("%s not run on %s: %s", test, current().name, reason)
                pytest.skip(f"not run on {current().name}: {reason}")
            Env.test_name = test
            Env.current = None
            build = current().name
            listed = known_miss(test, build, "responses")
            try:
                await function(dut)
            except TargetMiss:
                raise
            except AssertionError as error:
                if listed is None or listed.symptom not in str(error):
                    raise
                record(Outcome(test, "responses", 1, 0, "known"))
                dut._log.warning("KNOWN ISSUE %s on %s (%s): %s", test, build, listed.reason, error)
                # The figures of the responses seen before the failure still
                # count, unless the test wrote them before it failed
                if Env.current is not None and not Env.current.figures_written:
                    Env.current.measure_latencies()
                    Env.current.check_figures()
                return
            finally:
                tkv_cover.save(test)
            # A row for every test or build is judged over the whole run by make -C dv targets
            if listed is not None and ANY in (listed.test, listed.build):
                record(Outcome(test, "responses", 0, 0, "pass"))
            elif listed is not None:
                record(Outcome(test, "responses", 0, 0, "listed-pass"))
                dut._log.error(
                    "LISTED KNOWN ISSUE NOW PASSES: %s on %s, figure responses (%s). Remove its row from KNOWN_MISSES.",
                    test,
                    build,
                    listed.reason,
                )

        return cocotb.test(**options)(run)

    return wrap


def mask(width: int) -> int:
    return (1 << width) - 1


@dataclass
class Request:
    op: int
    order: int = 0
    count: int = 0
    page: int = 0
    # Idle cycles before the request is presented, None for the driver's own random gap
    gap: Optional[int] = None
    tag: int = 0

    def describe(self) -> str:
        name = Op(self.op).name if self.op in Op._value2member_map_ else str(self.op)
        text = f"{name} order {self.order}"
        if self.op == Op.BATCH:
            text += f" count {self.count}"
        if self.op == Op.FREE:
            text += f" page {self.page}"
        return text + f" tag {self.tag}"


@dataclass
class Ticket:
    """One request from presentation to its checked response."""

    stream: int
    request: Request
    accept_cycle: Optional[int] = None
    sequence: Optional[int] = None
    expected_status: Optional[Status] = None
    expected_pages: list[int] = field(default_factory=list)
    response_cycle: Optional[int] = None
    taken_cycle: Optional[int] = None
    status: Optional[int] = None
    pages: list[int] = field(default_factory=list)

    @property
    def done(self) -> bool:
        return self.taken_cycle is not None

    # Cycles in which an older response on the stream was valid and not taken
    blocked: int = 0
    # First cycle of i_req_valid, and the cycles of the wait for acceptance in
    # which the stream's own oldest response was valid and not taken
    present_cycle: Optional[int] = None
    own_held_cycles: list[int] = field(default_factory=list)
    # Other streams valid in the first cycle, when i_req_valid rose there
    rose_among: int = 0
    # No other stream valid in the acceptance cycle or the one before, and
    # the model facts that the cover points took before the request
    alone: bool = False
    facts: dict = field(default_factory=dict)

    @property
    def own_held(self) -> int:
        return len(self.own_held_cycles)

    @property
    def port_hold(self) -> int:
        return self.accept_cycle - self.present_cycle - self.own_held

    @property
    def from_valid(self) -> int:
        return self.port_hold + self.latency

    @property
    def latency(self) -> int:
        # A response cannot show while an older one on its stream is held, so
        # the older response's backpressure is left out.
        return self.response_cycle - self.accept_cycle - self.blocked

    def kind(self) -> str:
        op = self.request.op
        if self.expected_status == Status.OK:
            return {Op.ALLOC: "alloc", Op.BATCH: "batch", Op.FREE: "free"}[Op(op)]
        if self.expected_status == Status.NO_SPACE:
            return "no space"
        return "rejected"


class StreamDriver:
    """Presents one stream's requests and holds each until it is accepted."""

    def __init__(self, stream: int, rng: random.Random, tag_w: int):
        self.stream = stream
        self.rng = rng
        self.tag_w = tag_w
        self.queue: deque[Ticket] = deque()
        self.current: Optional[Ticket] = None
        self.wait = 0
        self.next_tag = 0
        self.gap_range = (0, 0)
        # Called for a new request when the queue runs dry
        self.source: Optional[Callable[[int], Optional[Request]]] = None

    def submit(self, request: Request) -> Ticket:
        request.tag = self.next_tag
        self.next_tag = (self.next_tag + 1) & mask(self.tag_w)
        ticket = Ticket(self.stream, request)
        self.queue.append(ticket)
        return ticket

    def clear(self) -> None:
        self.queue.clear()
        self.current = None
        self.wait = 0
        self.source = None

    @property
    def busy(self) -> bool:
        return self.current is not None or bool(self.queue) or self.source is not None

    def present(self) -> Optional[Ticket]:
        """Ticket presented in this cycle, or None while idle."""
        if self.current is not None:
            return self.current
        if not self.queue and self.source is not None:
            request = self.source(self.stream)
            if request is not None:
                self.submit(request)
        if not self.queue:
            return None
        head = self.queue[0]
        if self.wait == 0:
            gap = head.request.gap
            self.wait = (self.rng.randint(*self.gap_range) if gap is None else gap) + 1
        self.wait -= 1
        if self.wait > 0:
            return None
        self.current = self.queue.popleft()
        return self.current

    def accepted(self) -> None:
        self.current = None


class StreamMonitor:
    """Drives one stream's response ready and records what it sees."""

    def __init__(self, stream: int, rng: random.Random):
        self.stream = stream
        self.rng = rng
        self.ready_probability = 1.0
        self.ready = 1
        # Response seen valid and not yet taken, with its first valid cycle
        self.held: Optional[tuple] = None
        self.held_cycle = 0

    def choose_ready(self) -> int:
        self.ready = 1 if self.rng.random() < self.ready_probability else 0
        return self.ready

    def clear(self) -> None:
        self.held = None


class Scoreboard:
    """Runs the model in acceptance order and checks every response."""

    def __init__(self, env: "Env"):
        self.env = env
        self.build = env.build
        self.model = self.new_model()
        self.sequence = 0
        self.expected: list[deque[Ticket]] = [deque() for _ in range(self.build.num_streams)]
        self.history: list[Ticket] = []
        self.held_intervals: list[deque[tuple[int, int]]] = [deque() for _ in range(self.build.num_streams)]
        # Cycle that took the last response of each stream
        self.last_taken: list[Optional[int]] = [None] * self.build.num_streams
        self.applied = 0
        # TKV_TRACE=1 logs every acceptance and response
        self.trace = os.environ.get("TKV_TRACE") == "1"

    def new_model(self) -> BuddyModel:
        return BuddyModel(self.build.num_pages, self.build.max_order, reserved=self.build.reserved)

    def reset(self) -> None:
        self.model = self.new_model()
        self.env.cover.reset()
        for held in self.held_intervals:
            held.clear()
        self.last_taken = [None] * self.build.num_streams
        for queue in self.expected:
            queue.clear()

    def outstanding(self) -> int:
        return sum(len(queue) for queue in self.expected)

    def on_accept(self, cycle: int, ticket: Ticket) -> None:
        request = ticket.request
        facts = self.env.cover.before(self.model, request.op, request.order, request.page)
        status, pages = self.model.apply(request.op, request.order, request.count, request.page)
        try:
            self.model.check_invariants()
        except AssertionError as error:
            raise TestbenchError(f"model invariant broken after {request.describe()} at cycle {cycle}: {error}")
        ticket.accept_cycle = cycle
        ticket.sequence = self.sequence
        ticket.facts = facts
        ticket.expected_status = Status(status)
        ticket.expected_pages = list(pages)
        if self.trace:
            self.env.dut._log.info(
                "accept cycle %d stream %d: %s -> %s %s", cycle, ticket.stream, request.describe(), ticket.expected_status.name, ticket.expected_pages
            )
        self.sequence += 1
        self.applied += 1
        self.expected[ticket.stream].append(ticket)
        self.history.append(ticket)
        self.env.cover.accept(self.model, ticket, facts)

    def on_response(self, stream: int, first_cycle: int, cycle: int, tag: int, status: int, count: int, pages: list[int]) -> Ticket:
        queue = self.expected[stream]
        if not queue:
            raise TestbenchError(
                f"stream {stream} returned a response at cycle {cycle} (tag {tag}, status {status}) with no request outstanding"
            )
        ticket = queue.popleft()
        # Cycles in which an older response held the port, each one valid and not taken
        held = self.held_intervals[stream]
        while held and held[0][1] <= ticket.accept_cycle:
            held.popleft()
        ticket.blocked = sum(max(0, min(taken, first_cycle) - max(valid, ticket.accept_cycle)) for valid, taken in held)
        if cycle > first_cycle:
            held.append((first_cycle, cycle))
        if self.trace:
            self.env.dut._log.info(
                "response cycle %d stream %d: tag %d status %d count %d pages %s", first_cycle, stream, tag, status, count, pages[:count]
            )
        ticket.response_cycle = first_cycle
        ticket.taken_cycle = cycle
        ticket.status = status
        ticket.pages = pages[:count]
        older_taken = self.last_taken[stream]
        self.last_taken[stream] = cycle

        expected_count = len(ticket.expected_pages)
        problems = []

        # A decode error is written by the edge that accepts it. It shows in
        # the next cycle, or in the one after the older response of its
        # stream is taken if that one still waits.
        if ticket.expected_status in DECODE_ERRORS:
            due = ticket.accept_cycle + 1 if older_taken is None else max(ticket.accept_cycle + 1, older_taken + 1)
            if first_cycle != due:
                problems.append(f"first valid in cycle {first_cycle} against {due} for a decode error")
        if tag != ticket.request.tag:
            problems.append(f"tag {tag} against {ticket.request.tag}")
        if status != ticket.expected_status:
            name = Status(status).name if status in Status._value2member_map_ else str(status)
            problems.append(f"status {name} against {ticket.expected_status.name}")
        if count != expected_count:
            problems.append(f"count {count} against {expected_count}")
        seen = pages[:expected_count]
        if seen != ticket.expected_pages:
            problems.append(f"pages {seen} against {ticket.expected_pages}")
        if any(pages[expected_count:]):
            problems.append(f"entries from {expected_count} on are not zero: {pages[expected_count:]}")
        if problems:
            raise TestbenchError(
                f"stream {stream} response at cycle {first_cycle} for {ticket.request.describe()} accepted at cycle "
                f"{ticket.accept_cycle} (request {ticket.sequence} since reset): " + ", ".join(problems)
            )
        return ticket


class ApbDriver:
    """APB4 master on the register port."""

    def __init__(self, env: "Env"):
        self.env = env
        self.dut = env.dut
        self.lock = Lock()
        # Access cycle of the last transfer, the one whose closing edge completes it
        self.access_cycle = -1
        self.dut.i_psel.value = 0
        self.dut.i_penable.value = 0
        self.dut.i_pwrite.value = 0
        self.dut.i_paddr.value = 0
        self.dut.i_pwdata.value = 0
        self.dut.i_pstrb.value = 0
        self.dut.i_pprot.value = 0

    async def access(self, address: int, write: bool, data: int = 0, strobe: int = 0xF) -> tuple[int, int]:
        dut = self.dut
        async with self.lock:
            await self.env.wait_apb()
            await FallingEdge(dut.i_clk)
            dut.i_psel.value = 1
            dut.i_penable.value = 0
            dut.i_pwrite.value = int(write)
            dut.i_paddr.value = address
            dut.i_pwdata.value = data
            dut.i_pstrb.value = strobe if write else 0
            await FallingEdge(dut.i_clk)
            dut.i_penable.value = 1
            await ReadOnly()
            self.access_cycle = self.env.cycle
            # Every access must complete in its first access cycle
            if int(dut.o_pready.value) != 1:
                raise TestbenchError(f"APB {'write' if write else 'read'} of 0x{address:03x} saw o_pready low in its access cycle")
            value = int(dut.o_prdata.value)
            error = int(dut.o_pslverr.value)
            await FallingEdge(dut.i_clk)
            dut.i_psel.value = 0
            dut.i_penable.value = 0
            dut.i_pwrite.value = 0
            return value, error

    async def read(self, address: int) -> int:
        value, error = await self.access(address, write=False)
        if error:
            raise TestbenchError(f"APB read of 0x{address:03x} returned PSLVERR")
        return value

    async def read_error(self, address: int) -> int:
        _, error = await self.access(address, write=False)
        return error

    async def write_error(self, address: int, data: int) -> int:
        _, error = await self.access(address, write=True, data=data)
        return error


class Env:
    """Clock, reset, stream agents, scoreboard, watchdog and figures."""

    test_name = "unnamed"
    # Environment of the running test, for the figures of a known failure
    current: Optional["Env"] = None

    def __init__(self, dut, seed: int, budget: int, name: str):
        self.dut = dut
        self.name = name
        self.build: Build = current()
        self.rng = random.Random(seed)
        self.budget = budget
        self.cycle = 0
        self.error: Optional[BaseException] = None
        self.in_reset = False
        # Cycle of the first edge with i_rst_n low, until the outputs have settled
        self.reset_edge: Optional[int] = None
        self.release_cycle: Optional[int] = None
        self.apb_from = 0
        self.initializing = False
        self.first_ready_cycle: Optional[int] = None
        self.last_progress = 0
        self.lifetimes: list[tuple[int, int]] = []
        self.latency: dict[str, list[int]] = {}
        self.init_cycles: list[int] = []
        self.reset_cycles = 0
        self.reset_done = Event()
        self.listeners: list[Callable[[Ticket], None]] = []
        # Worst value of every figure the test measured, with what showed it
        self.figures: dict[str, tuple[float, float, str]] = {}
        self.figures_written = False

        build = self.build
        self.streams = build.num_streams
        self.drivers = [StreamDriver(s, random.Random(self.rng.random()), build.tag_w) for s in range(self.streams)]
        self.monitors = [StreamMonitor(s, random.Random(self.rng.random())) for s in range(self.streams)]
        self.cover = PortCover(build.max_order, build.num_streams, free_bound(build.max_order))
        self.scoreboard = Scoreboard(self)
        self.apb = ApbDriver(self)
        self._driven = {}
        # Tickets in the engine at the last reset, and the cycles of REINIT writes
        self.reset_in_flight: list[tuple[int, list[Ticket]]] = []
        self.reset_presenting = False
        self.reset_edges = 0
        self.reinits: list[int] = []
        # Setup cycles of STATUS reads that fall in the cycle after an acceptance
        self.status_setups: list[int] = []
        self.cover_from: dict[str, int] = {}
        self.last_accept: list[int] = [-1] * self.streams
        # Fairness of holds, per stream with a waiting ALLOC or BATCH: the
        # cycle after which acceptances of other streams count, those counted,
        # and whether its oldest response was held since the count started
        self.fair_from: list[Optional[int]] = [None] * self.streams
        self.overtaken: list[list[str]] = [[] for _ in range(self.streams)]
        self.fair_held = [False] * self.streams
        self.fairness_worst: Optional[tuple[int, str]] = None
        # Port rules: i_req_valid of the last three cycles, newest last, and
        # the last two acceptance cycles of each stream
        self.valid_log: deque[int] = deque([0, 0, 0], maxlen=3)
        self.accepts: list[deque[int]] = [deque(maxlen=2) for _ in range(self.streams)]
        # Initialization timing: first cycle of the initialization, what
        # started it, the last STATUS read that showed INIT_BUSY, the first
        # that showed it low, and after a REINIT the idle wait W that the
        # ports allow and the least W that the STATUS reads allow within it
        self.init_from: Optional[int] = None
        self.init_cause = ""
        self.init_last_busy: Optional[int] = None
        self.init_done_cycle: Optional[int] = None
        self.init_busy_before: Optional[int] = None
        self.reinit_write: Optional[int] = None
        self.reinit_wait_range: Optional[tuple[int, int]] = None
        self.reinit_idle_wait: Optional[int] = None
        self.reinit_exact_wait: Optional[tuple[int, str]] = None
        self.init_misses: list[str] = []

        # Reset is held from time zero, so no edge sees the random initial state out of reset
        dut.i_rst_n.value = 0
        dut.i_req_valid.value = 0
        dut.i_req_tag.value = 0
        dut.i_req_op.value = 0
        dut.i_req_order.value = 0
        dut.i_req_count.value = 0
        dut.i_req_page.value = 0
        dut.i_rsp_ready.value = 0

    @property
    def model(self) -> BuddyModel:
        return self.scoreboard.model

    # Bring-up

    @classmethod
    async def create(cls, dut, seed: int, budget: int, name: str = "") -> "Env":
        """Budget counts the cycles of the test itself, and every reset adds
        its own initialization allowance."""
        # Hits of a test that ended before its finish are kept too
        tkv_cover.save()
        # A plain cocotb test does not set the name, so it is taken from the
        # calling test function, and its figures are not filed under the
        # test that ran before it
        frame = inspect.currentframe()
        while frame is not None and not frame.f_code.co_name.startswith("test_"):
            frame = frame.f_back
        if frame is not None:
            Env.test_name = frame.f_code.co_name
        env = cls(dut, seed, budget, name)
        Env.current = env
        env.cover_from = dict(tkv_cover.COVERAGE.hits)
        Clock(dut.i_clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        env._task = cocotb.start_soon(env._run())
        await env.reset()
        await env.check_params()
        await env.check_free_counts()
        return env

    async def reset(self, cycles: int = 5) -> None:
        """Synchronous reset, then wait for the pool to be built."""
        # The cycle loop applies the reset at a falling edge, so no request
        # can be accepted against a model that was already rebuilt.
        self.reset_done.clear()
        self.budget += self.init_budget()
        self.reset_cycles = cycles
        await self.reset_done.wait()
        self.raise_error()
        await self.wait_init()

    def _apply_reset(self) -> None:
        if not self.in_reset:
            if any(t.accept_cycle == self.cycle and t.expected_status in DECODE_ERRORS for queue in self.scoreboard.expected for t in queue):
                tkv_cover.hit("review.V1")
            self.reset_edges = 0
            self.in_reset = True
            self.reset_edge = self.cycle
            self.dut.i_rst_n.value = 0
            self.reset_in_flight = [(s, list(queue)) for s, queue in enumerate(self.scoreboard.expected) if self.monitors[s].held is None]
            # A stream accepted in the last cycle presents its next request one cycle later
            self.reset_presenting = all(
                driver.current is not None or self.cycle - self.last_accept[s] <= 2 for s, driver in enumerate(self.drivers)
            )
            for driver in self.drivers:
                driver.clear()
            for monitor in self.monitors:
                monitor.clear()
            self.scoreboard.reset()
            self.fair_from = [None] * self.streams
            self.overtaken = [[] for _ in range(self.streams)]
            self.fair_held = [False] * self.streams
            self.valid_log.extend([0, 0, 0])
            for accepts in self.accepts:
                accepts.clear()
        self.reset_edges += 1
        self.reset_cycles -= 1

    def _release_reset(self) -> None:
        self.dut.i_rst_n.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle
        self.apb_from = self.cycle + APB_AFTER_RESET_CYCLES
        self.initializing = True
        self.first_ready_cycle = None
        self.init_from = self.cycle
        self.init_cause = "reset release"
        self.init_last_busy = None
        self.reset_done.set()

    async def wait_apb(self) -> None:
        """Hold a transfer until its setup phase can fall in the third cycle
        with i_rst_n high or later. Called at a falling edge the cycle count
        may not have moved on yet, which only delays the transfer."""
        while self.in_reset or self.cycle < self.apb_from - 1:
            await RisingEdge(self.dut.i_clk)

    def init_budget(self) -> int:
        build = self.build
        blocks = build.num_pages >> (build.max_order - 1)
        return 4 * (build.num_pages // 64 + blocks) + 4000

    def init_figure(self, idle_wait: Optional[int]) -> tuple[int, str]:
        """Initialization time of the current pool, from reset with no idle
        wait, and otherwise from the cycle after the REINIT write."""
        model = self.model
        blocks, jumps = init_walk(model)
        if blocks != len(model.initial_blocks):
            raise TestbenchError(f"the walk finds {blocks} blocks and the model {len(model.initial_blocks)}")
        clear = init_clear_cycles(model.num_pages)
        steps = INIT_STEP_CYCLES * (blocks + jumps)
        if idle_wait is None:
            return clear + steps + INIT_RESET_CYCLES, f"{clear} + {INIT_STEP_CYCLES} x ({blocks} blocks + {jumps} jumps) + {INIT_RESET_CYCLES}"
        return (
            idle_wait + clear + steps + INIT_REINIT_CYCLES,
            f"{idle_wait} idle wait + {clear} + {INIT_STEP_CYCLES} x ({blocks} blocks + {jumps} jumps) + {INIT_REINIT_CYCLES}",
        )

    async def wait_init(self) -> None:
        """Poll STATUS back to back until INIT_BUSY reads 0. The loop times
        every STATUS read against the time of the interface."""
        start = self.cycle
        while True:
            status = await self.apb.read(ADDR_STATUS)
            self.raise_error()
            if not status & STATUS_INIT_BUSY:
                break
            if self.cycle - start > self.init_budget():
                self.fail(f"STATUS.INIT_BUSY still reads 1 after {self.cycle - start} cycles of initialization")
        self.initializing = False
        if self.first_ready_cycle is not None and self.init_last_busy is not None and self.first_ready_cycle <= self.init_last_busy:
            self.fail(
                f"o_req_ready rose at cycle {self.first_ready_cycle} while STATUS.INIT_BUSY read 1 for cycle {self.init_last_busy}"
            )
        self.last_progress = self.cycle

    def _note_status(self, cycle: int, value: int) -> None:
        """A STATUS read, with the cycle whose value it returned. INIT_BUSY
        must read 1 for exactly the initialization time of the interface, so
        the last read of 1 may not come after it and the first read of 0 may
        not come within it. After a REINIT the idle wait W is known from the
        ports only within a range, so the reads must allow some W in it. A
        miss is kept and fails the test in finish, so that the test still
        runs its own checks."""
        if self.init_from is None:
            return
        if value & STATUS_INIT_BUSY:
            self.init_last_busy = cycle
            return
        start = self.init_from
        cause = self.init_cause
        self.init_from = None
        # The bounds of a REINIT use the end of the initialization before it
        if cause != "reset release":
            if self.reinit_exact_wait is not None:
                low = high = self.reinit_exact_wait[0]
                reason = self.reinit_exact_wait[1]
            else:
                low, high, reason = self.reinit_wait_bounds(self.reinit_write)
        self.init_done_cycle = cycle
        self.init_busy_before = start if self.init_last_busy is None else self.init_last_busy
        busy = 0 if self.init_last_busy is None else self.init_last_busy - start + 1
        done = cycle - start + 1
        if cause == "reset release":
            figure, terms = self.init_figure(None)
            self.init_cycles.append(busy)
            self.dut._log.info(
                "initialization after the %s took %d to %d cycles from cycle %d, the interface gives %s = %d",
                cause,
                busy,
                done - 1,
                start,
                terms,
                figure,
            )
            if busy <= figure < done:
                tkv_cover.hit("review.T13")
                if self.reset_edges == 1:
                    tkv_cover.hit("review.V2")
                return
            miss = (
                f"STATUS.INIT_BUSY read 1 for cycle {self.init_last_busy} and 0 for cycle {cycle}, so the initialization after "
                f"the {cause} (from cycle {start}) took {busy} to {done - 1} cycles, against {terms} = {figure}"
            )
            self.init_misses.append(miss)
            self.dut._log.error("INITIALIZATION TIME WRONG: %s", miss)
            return

        # The reads allow W from busy - fixed to done - 1 - fixed
        fixed, terms = self.init_figure(0)
        terms = terms.replace("0 idle wait", "W")
        least = max(low, busy - fixed)
        most = min(high, done - 1 - fixed)
        self.init_cycles.append(busy)
        self.reinit_wait_range = (low, high)
        self.reinit_idle_wait = least
        self.dut._log.info(
            "initialization after the %s took %d to %d cycles from cycle %d, the interface gives %s with W from %d to %d "
            "(%s), so %d to %d cycles, and the reads give W from %d to %d",
            cause,
            busy,
            done - 1,
            start,
            terms,
            low,
            high,
            reason,
            low + fixed,
            high + fixed,
            busy - fixed,
            done - 1 - fixed,
        )
        if least <= most:
            tkv_cover.hit("review.T13")
            if low > 0:
                tkv_cover.hit("review.W3")
            return
        miss = (
            f"STATUS.INIT_BUSY read 1 for cycle {self.init_last_busy} and 0 for cycle {cycle}, so the initialization after "
            f"the {cause} (from cycle {start}) took {busy} to {done - 1} cycles, against {terms} = {low + fixed} to "
            f"{high + fixed} for W from {low} to {high} ({reason})"
        )
        self.init_misses.append(miss)
        self.dut._log.error("INITIALIZATION TIME WRONG: %s", miss)

    def reinit_wait_bounds(self, write: int) -> tuple[int, int, str]:
        """Idle wait W of a REINIT written in the given cycle, bounded from
        the ports. The engine is busy in the cycle before a response shows
        when that response was not waiting behind an older one of its stream
        and was not written at acceptance, so W is at least 2 + b - write for
        the last such busy cycle b from write - 2 on. Any other request
        waits in the engine in the cycle after its acceptance, so one
        accepted from write - 3 to the write cycle gives W of 2 or more even
        when its response waited behind an older one. Decode errors are
        answered at acceptance and leave no work in the engine, so they bound
        W neither way. The engine's pending
        map and table updates and queue refills are not visible, so the
        upper bound adds their drain time to the last response. Requests
        accepted before the last initialization ended are left out, because
        the engine is idle when INIT_BUSY falls. A response left valid
        through that initialization still holds back the next one of its
        stream, so the streams are followed from the reset on."""
        after = self.init_busy_before if self.init_busy_before is not None else -1
        since = self.release_cycle if self.release_cycle is not None else -1
        tickets = [t for t in self.scoreboard.history if t.accept_cycle is not None and since < t.accept_cycle <= write]
        previous: dict[int, Ticket] = {}
        busy_until: Optional[int] = None
        shown_by: Optional[int] = None
        recent = False
        for ticket in sorted(tickets, key=lambda t: t.accept_cycle):
            older = previous.get(ticket.stream)
            previous[ticket.stream] = ticket
            if ticket.accept_cycle <= after or ticket.expected_status in DECODE_ERRORS:
                continue
            if ticket.accept_cycle >= write - 3:
                recent = True
            if ticket.response_cycle is None:
                shown_by = self.cycle
                continue
            shown_by = ticket.response_cycle if shown_by is None else max(shown_by, ticket.response_cycle)
            behind = older is not None and (older.taken_cycle is None or older.taken_cycle >= ticket.response_cycle - 1)
            if not behind and ticket.response_cycle - 1 > ticket.accept_cycle:
                last = ticket.response_cycle - 1
                busy_until = last if busy_until is None else max(busy_until, last)

        low = 0 if busy_until is None or busy_until < write - 2 else max(2, 2 + busy_until - write)
        if recent:
            low = max(low, 2)
        drain = idle_drain_bound(self.build.num_pages)
        if shown_by is None:
            # Nothing but decode errors accepted since the engine was last idle at the end of an initialization
            idle_by = self.init_done_cycle if self.init_done_cycle is not None else write
            reason = f"no request other than a decode error accepted since the initialization that ended by cycle {idle_by}"
        else:
            idle_by = shown_by + drain
            reason = f"last response valid at cycle {shown_by}, plus {drain} cycles of drain"
        if busy_until is not None:
            reason += f", engine busy in cycle {busy_until}"
        if recent:
            reason += f", a request other than a decode error accepted from cycle {write - 3} on"
        high = 0 if idle_by <= write - 2 else 2 + max(0, idle_by - (write + 1))
        return low, max(low, high), reason

    async def check_params(self) -> None:
        build = self.build
        identity = await self.apb.read(ADDR_ID)
        if identity != ID_VALUE:
            self.fail(f"ID reads 0x{identity:08x}, expected 0x{ID_VALUE:08x}")
        params = await self.apb.read(ADDR_PARAMS)
        expected = (
            (build.num_pages.bit_length() - 1)
            | build.max_order << 8
            | (build.num_streams - 1) << 12
            | build.num_rsv << 16
            | build.rsp_slots << 20
        )
        if params != expected:
            self.fail(f"PARAMS reads 0x{params:08x}, expected 0x{expected:08x}")

    # Per-cycle loop

    def _write(self, name: str, value: int) -> None:
        if self._driven.get(name) != value:
            self._driven[name] = value
            getattr(self.dut, name).value = value

    async def _run(self) -> None:
        try:
            await self._loop()
        except Exception as error:
            if self.error is None:
                self.error = error
            self.dut._log.error("%s", error)

    async def _loop(self) -> None:
        dut = self.dut
        build = self.build
        tag_w = build.tag_w
        falling = FallingEdge(dut.i_clk)
        settle = ReadOnly()
        while True:
            await falling
            self.cycle += 1
            if self.cycle > self.budget:
                raise TestbenchError(f"cycle budget of {self.budget} cycles used up")

            # Reset sequencing
            if self.reset_cycles > 0:
                self._apply_reset()
            elif self.in_reset:
                self._release_reset()

            # The ready of the last edge, before this cycle's inputs are driven
            ready_before = dut.o_req_ready.value

            # Drive requests and response ready
            presented: list[Optional[Ticket]] = [None] * self.streams
            fresh: list[Ticket] = []
            valid = tag = op = order = count = page = ready = 0
            if not self.in_reset:
                for s, driver in enumerate(self.drivers):
                    ticket = driver.present()
                    presented[s] = ticket
                    if ticket is not None:
                        request = ticket.request
                        if ticket.present_cycle is None:
                            ticket.present_cycle = self.cycle
                            fresh.append(ticket)
                        valid |= 1 << s
                        tag |= (request.tag & mask(tag_w)) << (tag_w * s)
                        op |= (request.op & mask(OP_W)) << (OP_W * s)
                        order |= (request.order & mask(ORDER_W)) << (ORDER_W * s)
                        count |= (request.count & mask(COUNT_W)) << (COUNT_W * s)
                        page |= (request.page & mask(REQ_PAGE_W)) << (REQ_PAGE_W * s)
                    ready |= self.monitors[s].choose_ready() << s
            self._write("i_req_valid", valid)
            if valid:
                self._write("i_req_tag", tag)
                self._write("i_req_op", op)
                self._write("i_req_order", order)
                self._write("i_req_count", count)
                self._write("i_req_page", page)
            self._write("i_rsp_ready", ready)
            for ticket in fresh:
                bit = 1 << ticket.stream
                if not self.valid_log[-1] & bit:
                    ticket.rose_among = valid & ~bit
            self.valid_log.append(valid)

            await settle

            # Reset checks
            # The reset input is registered. In the cycle of the first low
            # edge the outputs may still be high, or unknown in a gate-level
            # run from X. From the next cycle o_req_ready and o_rsp_valid
            # must be known and low, and the other control outputs known from
            # the third, whether or not i_rst_n is still low by then.
            if self.reset_edge is not None:
                since = self.cycle - self.reset_edge
                if since == 0:
                    rsp_first = dut.o_rsp_valid.value
                    self._cover_reset(int(rsp_first) if rsp_first.is_resolvable else 0)
                    continue
                settled = since >= RESET_SETTLE_CYCLES
                names = CONTROL_OUTPUTS if settled else HANDSHAKE_OUTPUTS
                unknown = [name for name in names if not getattr(dut, name).value.is_resolvable]
                if unknown:
                    raise TestbenchError(
                        f"{', '.join(unknown)} unknown at cycle {self.cycle}, {since} cycles after the first edge with i_rst_n low"
                    )
                req_ready = int(dut.o_req_ready.value)
                rsp_valid = int(dut.o_rsp_valid.value)
                if req_ready or rsp_valid:
                    raise TestbenchError(
                        f"o_req_ready 0x{req_ready:x} or o_rsp_valid 0x{rsp_valid:x} high at cycle {self.cycle}, {since} cycles "
                        f"after the first edge with i_rst_n low (cycle {self.reset_edge})"
                    )
                if self.in_reset or not settled:
                    continue
                self.reset_edge = None
            req_ready = int(dut.o_req_ready.value)
            rsp_valid = int(dut.o_rsp_valid.value)
            if self.initializing:
                if req_ready and self.first_ready_cycle is None:
                    self.first_ready_cycle = self.cycle
                # The STATUS poll runs behind the ports, and a decode error
                # accepted in the first ready cycle is answered before the
                # poll sees INIT_BUSY low. Only a response before any ready
                # is a fault.
                if rsp_valid and self.first_ready_cycle is None:
                    raise TestbenchError(f"o_rsp_valid 0x{rsp_valid:x} high during initialization at cycle {self.cycle}")

            # Registered ready
            # No clock edge lies between the two samples, so a change can only
            # come from the inputs driven in this cycle.
            if ready_before.is_resolvable and int(ready_before) != req_ready:
                raise TestbenchError(
                    f"o_req_ready changed from 0x{int(ready_before):x} to 0x{req_ready:x} within cycle {self.cycle}, with "
                    f"i_req_valid 0x{self.valid_log[-2]:x} in the cycle before and 0x{valid:x} in this one, so it does not "
                    "come from a register"
                )

            # STATUS reads, timed against the initialization bound
            if int(dut.i_psel.value) and int(dut.i_penable.value) and not int(dut.i_pwrite.value):
                if int(dut.i_paddr.value) == ADDR_STATUS:
                    self._note_status(self.cycle - 1, int(dut.o_prdata.value))
                    if max(self.last_accept) == self.cycle - 2:
                        self.status_setups.append(self.cycle - 1)

            # Responses held back by their streams
            held_back = rsp_valid & ~ready
            for s in range(self.streams):
                if held_back >> s & 1:
                    tkv_cover.hit(f"held_response.{s}")
                    if presented[s] is not None:
                        presented[s].own_held_cycles.append(self.cycle)
                        if valid == 1 << s and len(self.scoreboard.expected[s]) >= build.rsp_slots:
                            tkv_cover.hit("review.U3")

            # Fairness windows
            # A window opens in the first cycle of an ALLOC or BATCH. Cycles with
            # the stream's oldest response held do not count, and the count
            # starts again in the cycle that takes that response.
            taken = rsp_valid & ready
            for s, ticket in enumerate(presented):
                if ticket is not None and ticket.request.op in ALLOCATING and self.fair_from[s] is None:
                    self.fair_from[s] = self.cycle
                    self.overtaken[s] = []
                    self.fair_held[s] = False
                if self.fair_from[s] is None:
                    continue
                if held_back >> s & 1:
                    self.fair_held[s] = True
                elif taken >> s & 1 and self.fair_held[s]:
                    self.fair_from[s] = self.cycle
                    self.overtaken[s] = []
                    self.fair_held[s] = False

            # Acceptances, at most one per cycle
            accepted = valid & req_ready
            if accepted & (accepted - 1):
                raise TestbenchError(f"streams 0x{accepted:x} were all accepted at cycle {self.cycle}")
            if accepted:
                s = accepted.bit_length() - 1
                if presented[s].request.op in ALLOCATING:
                    for other in range(self.streams):
                        waiting = presented[other]
                        if other != s and waiting is not None and waiting.request.op in ALLOCATING and held_back >> other & 1:
                            tkv_cover.hit("review.T11")
                self._check_port(s, presented[s])
                presented[s].alone = not ((self.valid_log[-1] | self.valid_log[-2]) & ~(1 << s))
                self.last_accept[s] = self.cycle
                self.accepts[s].append(self.cycle)
                self._note_fairness(s, presented[s], held_back)
                self.scoreboard.on_accept(self.cycle, presented[s])
                self.drivers[s].accepted()
                self.last_progress = self.cycle

            # Responses
            if rsp_valid:
                rsp_tag = int(dut.o_rsp_tag.value)
                rsp_status = int(dut.o_rsp_status.value)
                rsp_count = int(dut.o_rsp_count.value)
                rsp_page = dut.o_rsp_page.value.to_unsigned()
            for s, monitor in enumerate(self.monitors):
                if not rsp_valid >> s & 1:
                    if monitor.held is not None:
                        raise TestbenchError(f"stream {s} dropped o_rsp_valid at cycle {self.cycle} before the response was taken")
                    continue
                fields = (
                    rsp_tag >> (tag_w * s) & mask(tag_w),
                    rsp_status >> (STATUS_W * s) & mask(STATUS_W),
                    rsp_count >> (COUNT_W * s) & mask(COUNT_W),
                    tuple(rsp_page >> (RSP_PAGE_W * (BATCH_MAX * s + e)) & mask(RSP_PAGE_W) for e in range(BATCH_MAX)),
                )
                if monitor.held is None:
                    monitor.held = fields
                    monitor.held_cycle = self.cycle
                elif monitor.held != fields:
                    raise TestbenchError(
                        f"stream {s} changed its response payload at cycle {self.cycle} before it was taken: {monitor.held} to {fields}"
                    )
                if ready >> s & 1:
                    ticket = self.scoreboard.on_response(s, monitor.held_cycle, self.cycle, fields[0], fields[1], fields[2], list(fields[3]))
                    monitor.held = None
                    self.last_progress = self.cycle
                    self.lifetimes.append((ticket.accept_cycle, ticket.response_cycle))
                    self.latency.setdefault(ticket.kind(), []).append(ticket.latency)
                    tkv_cover.COVERAGE.note_latency(ticket.latency)
                    for listener in self.listeners:
                        listener(ticket)

            # Cycle watchdog
            waiting = self.scoreboard.outstanding() or any(d.current is not None for d in self.drivers)
            if waiting and self.cycle - self.last_progress > HANG_CYCLES:
                raise TestbenchError(self._hang_report())

    def _cover_reset(self, rsp_valid: int) -> None:
        """A response that shows in the first reset cycle left the engine
        before the reset edge, so its stream is left out."""
        tickets = [t for s, queue in self.reset_in_flight if not rsp_valid >> s & 1 for t in queue]
        in_flight = self.cover.event(tickets, self.cycle)
        if in_flight and self.reset_presenting:
            tkv_cover.hit("corner.reset_full_traffic")
        self.reset_in_flight = []

    def note_reinit(self, cycle: int, wait: Optional[tuple[int, str]] = None) -> None:
        """CTRL.REINIT written in the access cycle given. A test that knows
        the exact idle wait from the specification, with its reason, passes
        it, and the ports then do not bound it."""
        self.reinits.append(cycle)
        self.init_from = cycle + 1
        self.init_cause = f"REINIT write of cycle {cycle}"
        self.init_last_busy = None
        self.reinit_write = cycle
        self.reinit_wait_range = None
        self.reinit_idle_wait = None
        self.reinit_exact_wait = wait

    def _cover_reinits(self) -> None:
        for cycle in self.reinits:
            window = [t for t in self.scoreboard.history if t.accept_cycle is not None and cycle - HANG_CYCLES < t.accept_cycle < cycle]
            # A response kept from showing by an older one may have left the engine already
            blocked = {
                t.stream
                for t in window
                if t.response_cycle is not None and t.response_cycle <= cycle < t.taken_cycle
            }
            tickets = [
                t for t in window if t.stream not in blocked and t.response_cycle is not None and t.response_cycle > cycle
            ]
            if self.cover.event(tickets, cycle):
                tkv_cover.hit("review.T7")
        self.reinits = []

    def _cover_contention(self) -> None:
        for level, duration in overlap_times(self.lifetimes).items():
            tkv_cover.hit(f"contention.{min(level, tkv_cover.MAX_STREAMS)}", duration)

    def _note_fairness(self, stream: int, ticket: Ticket, held_back: int) -> None:
        """At most NUM_STREAMS - 1 ALLOC or BATCH requests of other streams are
        accepted in the window of a waiting one."""
        if ticket.request.op not in ALLOCATING:
            return
        self.fair_from[stream] = None
        name = f"{ticket.request.describe()} on stream {stream} at cycle {self.cycle}"
        if self.fairness_worst is None:
            self.fairness_worst = (0, f"no ALLOC or BATCH was overtaken, first accepted was {name}")
        for other in range(self.streams):
            since = self.fair_from[other]
            if other == stream or since is None or since >= self.cycle or held_back >> other & 1:
                continue
            self.overtaken[other].append(name)
            count = len(self.overtaken[other])
            if self.fairness_worst is None or count > self.fairness_worst[0]:
                waiting = self.drivers[other].current
                what = waiting.request.describe() if waiting is not None else "a request"
                detail = (
                    f"{what} on stream {other}, presented at cycle {waiting.present_cycle if waiting else '?'}, "
                    f"counted from cycle {since}: " + "; ".join(self.overtaken[other])
                )
                self.fairness_worst = (count, detail)

    def _check_port(self, stream: int, ticket: Ticket) -> None:
        """Port rules at each acceptance. A request that rises while another
        stream is valid waits at least two cycles. A request is taken in its
        first cycle only on a repeat grant, which a lone stream gets after an
        acceptance. A repeat is followed by a gap, and a stream taken twice
        within three cycles was alone in the cycle between."""
        cycle = self.cycle
        bit = 1 << stream
        before = self.valid_log[-2] & ~bit
        accepts = self.accepts[stream]
        previous = accepts[-1] if accepts else None
        text = f"stream {stream} {ticket.request.describe()} presented at cycle {ticket.present_cycle} and accepted at cycle {cycle}"
        if ticket.rose_among and cycle < ticket.present_cycle + 2:
            self.fail(f"{text}, but its valid rose while streams 0x{ticket.rose_among:x} were valid")
        if cycle == ticket.present_cycle and previous != cycle - 1:
            self.fail(f"{text}, in its first cycle, without an acceptance of its stream in the cycle before")
        if previous == cycle - 1:
            if before:
                self.fail(f"{text} on a repeat grant after cycle {previous}, while streams 0x{before:x} were valid in cycle {previous}")
            if len(accepts) == 2 and accepts[0] == cycle - 2:
                self.fail(f"{text}, the third acceptance of its stream in three cycles")
        elif previous == cycle - 2 and before:
            self.fail(f"{text}, two cycles after cycle {previous}, while streams 0x{before:x} were also valid in cycle {cycle - 1}")

    def _hang_report(self) -> str:
        lines = [f"no acceptance or response for {HANG_CYCLES} cycles (cycle {self.cycle})"]
        for s, driver in enumerate(self.drivers):
            if driver.current is not None:
                lines.append(f"  stream {s} waits for acceptance of {driver.current.request.describe()}")
            for ticket in self.scoreboard.expected[s]:
                lines.append(
                    f"  stream {s} waits for the response to {ticket.request.describe()} accepted at cycle {ticket.accept_cycle}"
                )
        return "\n".join(lines)

    # Test-side helpers

    def fail(self, message: str) -> None:
        error = TestbenchError(message)
        if self.error is None:
            self.error = error
        raise error

    def raise_error(self) -> None:
        if self.error is not None:
            raise self.error
        if self._task.done():
            raise TestbenchError("the cycle loop stopped")

    async def cycles(self, count: int) -> None:
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)
            self.raise_error()

    def send(self, request: Request, stream: int = 0) -> Ticket:
        return self.drivers[stream].submit(request)

    def busy(self) -> bool:
        return any(d.busy for d in self.drivers) or self.scoreboard.outstanding() > 0

    async def settle(self) -> None:
        """Wait until every submitted request has been answered and taken."""
        while self.busy():
            await RisingEdge(self.dut.i_clk)
            self.raise_error()
        self.raise_error()

    async def do(self, request: Request, stream: int = 0) -> Ticket:
        ticket = self.send(request, stream)
        await self.settle()
        return ticket

    def expect(self, ticket: Ticket, status: Status, pages: Optional[list[int]] = None) -> None:
        """Check a directed result against the value the specification gives."""
        if ticket.status != status or ticket.expected_status != status:
            self.fail(
                f"{ticket.request.describe()} returned {ticket.status} with model {ticket.expected_status}, the specification gives {status.name}"
            )
        if pages is not None and ticket.pages != pages:
            self.fail(f"{ticket.request.describe()} returned pages {ticket.pages}, the specification gives {pages}")

    def set_gaps(self, low: int, high: int) -> None:
        for driver in self.drivers:
            driver.gap_range = (low, high)

    def set_backpressure(self, probabilities: list[float]) -> None:
        for monitor, probability in zip(self.monitors, probabilities):
            monitor.ready_probability = probability

    async def wait_idle(self) -> None:
        start = self.cycle
        while not (await self.apb.read(ADDR_STATUS)) & STATUS_IDLE:
            if self.cycle - start > HANG_CYCLES:
                self.fail(f"STATUS.IDLE still reads 0 {HANG_CYCLES} cycles after the last response")

    async def check_free_counts(self) -> None:
        await self.settle()
        await self.wait_idle()
        for order in range(self.build.max_order):
            seen = await self.apb.read(ADDR_FREE + 4 * order)
            expected = self.model.free_count(order)
            if seen != expected:
                self.fail(f"FREE_{order} reads {seen}, the model has {expected} free blocks of order {order}")

    async def free_all(self) -> None:
        """Free every live block, then check the pool is back to its initial blocks."""
        await self.settle()
        live = sorted(self.model.live.items())
        self.rng.shuffle(live)
        for index, (page, order) in enumerate(live):
            self.send(Request(Op.FREE, order=order, page=page), index % self.streams)
        await self.settle()
        if not self.model.is_initial():
            self.fail("the pool did not return to its initial blocks after every block was freed")
        await self.check_free_counts()

    async def restart(self) -> None:
        """Reset and rebuild the pool. On a drained pool of 2^20 pages this is
        far cheaper than freeing every block with the model checked after each."""
        await self.settle()
        await self.reset()
        await self.check_free_counts()

    # Figures

    def report(self) -> None:
        log = self.dut._log
        build = self.build
        targets = {"alloc": 20, "batch": 20, "free": 2 * build.max_order + 8}
        log.info("%s on build %s: %d requests over %d cycles", self.name, build.name, self.scoreboard.applied, self.cycle)
        for kind in sorted(self.latency):
            values = self.latency[kind]
            target = targets.get(kind)
            note = f", target {target}" if target is not None else ""
            log.info(
                "latency %-9s %6d responses, mean %5.1f, max %3d cycles%s",
                kind,
                len(values),
                sum(values) / len(values),
                max(values),
                note,
            )
        if self.lifetimes:
            log.info("%s", format_overlap(overlap_shares(self.lifetimes, max_level=8)))

    def throughput(self, tickets: list[Ticket]) -> float:
        cycles = [t.accept_cycle for t in tickets if t.accept_cycle is not None]
        if len(cycles) < 2:
            return 0.0
        return (max(cycles) - min(cycles)) / (len(cycles) - 1)

    def measure(self, figure: str, value: float, bound: float, detail: str = "") -> None:
        """Keep the worst value of a figure for the check at the end of the test."""
        if figure not in FIGURES:
            raise ValueError(f"unknown figure {figure!r}")
        # The throughput bound holds for the default response slots, and with
        # fewer slots latency limits a stream instead
        slots = default_rsp_slots(self.build.num_streams)
        if figure in THROUGHPUT_FIGURES and self.build.rsp_slots != slots:
            self.dut._log.info(
                "%s %s not judged: the bound is stated for the default RSP_SLOTS %d, this build has %d",
                figure,
                format_value(value),
                slots,
                self.build.rsp_slots,
            )
            return
        previous = self.figures.get(figure)
        higher_is_better = FIGURES[figure]
        if previous is not None:
            if previous[1] != bound:
                raise ValueError(f"figure {figure!r} measured against bounds {previous[1]} and {bound}")
            worse = value < previous[0] if higher_is_better else value > previous[0]
            if not worse:
                return
        self.figures[figure] = (value, bound, detail)

    def measure_latencies(self) -> None:
        build = self.build
        bounds = {Op.ALLOC: ("alloc latency", ALLOC_BOUND), Op.BATCH: ("batch latency", ALLOC_BOUND), Op.FREE: ("free latency", free_bound(build.max_order))}
        # A batch that follows another batch of its order closely is kept as
        # a figure of its own, because one known miss covers that case only.
        last_batch: dict[int, int] = {}
        for ticket in self.scoreboard.history:
            if ticket.accept_cycle is None or ticket.request.op not in bounds:
                continue
            request = ticket.request
            behind = False
            if request.op == Op.BATCH:
                previous = last_batch.get(request.order)
                behind = previous is not None and ticket.accept_cycle - previous <= BATCH_FOLLOW_CYCLES
                last_batch[request.order] = ticket.accept_cycle
            if ticket.response_cycle is None:
                continue
            # The allocation bound holds whenever the blocks exist, and NO_SPACE has a figure of its own
            if request.op in ALLOCATING and ticket.expected_status == Status.NO_SPACE:
                detail = f"{ticket.request.describe()} on stream {ticket.stream} accepted at cycle {ticket.accept_cycle}"
                self.measure("no space latency", ticket.latency, ALLOC_BOUND, detail)
                continue
            if request.op in ALLOCATING and ticket.expected_status != Status.OK:
                continue
            figure, bound = bounds[Op(request.op)]
            if behind:
                figure = "batch latency behind batch"
            detail = f"{ticket.request.describe()} on stream {ticket.stream} accepted at cycle {ticket.accept_cycle}"
            self.measure(figure, ticket.latency, bound, detail)
            detail += f", presented at cycle {ticket.present_cycle}"
            if request.op in ALLOCATING:
                self.measure("valid to response", ticket.from_valid, None, detail)
            else:
                self.measure("free valid to response", ticket.from_valid, None, detail)
        # The wait at the port counts for refused allocations too
        for ticket in self.scoreboard.history:
            if ticket.request.op in ALLOCATING and ticket.accept_cycle is not None and ticket.present_cycle is not None:
                detail = (
                    f"{ticket.request.describe()} on stream {ticket.stream} presented at cycle {ticket.present_cycle}, "
                    f"accepted at cycle {ticket.accept_cycle}, {ticket.own_held} cycles with its own response held"
                )
                self.measure("port hold", ticket.port_hold, None, detail)
        if self.fairness_worst is not None:
            waited, detail = self.fairness_worst
            self.measure("fairness", waited, fairness_bound(self.streams), detail)

    def measure_turn_holds(self, tickets: list[Ticket], bound: int, what: str, state: str = "") -> None:
        """Cycles from taking the allocation turn to acceptance, for the
        allocations among the tickets, against H of the state they met. The
        turn is taken no earlier than the presentation and the cycle after
        the previous allocation's acceptance, because no other allocation is
        accepted while one holds the turn. The figure can only come out
        longer than the true hold. A request that holds the turn from its
        first valid cycle is answered within H plus the allocation bound of
        that cycle, which is the latency that its stream sees. A state with
        a bound of its own, such as a quiet engine, names its own figures."""
        wanted = {id(t) for t in tickets}
        if len(wanted) != len(tickets) or not tickets:
            raise TestbenchError(f"{what}: no allocation or a repeated one given for the turn hold")
        previous = None
        found = 0
        for ticket in sorted((t for t in self.scoreboard.history if t.accept_cycle is not None), key=lambda t: t.sequence):
            if ticket.request.op not in ALLOCATING:
                continue
            if id(ticket) in wanted and ticket.present_cycle is not None:
                found += 1
                start = ticket.present_cycle if previous is None else max(ticket.present_cycle, previous + 1)
                own = sum(1 for cycle in ticket.own_held_cycles if cycle >= start)
                detail = f"{what}: {ticket.request.describe()} on stream {ticket.stream}, turn from cycle {start}, accepted at cycle {ticket.accept_cycle}"
                suffix = f", {state}" if state else ""
                self.measure("turn hold" + suffix, ticket.accept_cycle - start - own, bound, detail)
                if start == ticket.present_cycle and ticket.response_cycle is not None and ticket.expected_status == Status.OK:
                    detail += f", answered at cycle {ticket.response_cycle}"
                    self.measure("turn valid to response" + suffix, ticket.from_valid, bound + ALLOC_BOUND, detail)
            previous = ticket.accept_cycle
        if found != sum(1 for t in tickets if t.request.op in ALLOCATING):
            raise TestbenchError(f"{what}: only {found} of the allocations given for the turn hold were accepted")

    def check_figures(self) -> None:
        """Write every figure to the results file and fail on a miss that is not listed."""
        log = self.dut._log
        test = self.test_name
        build = self.build.name
        self.figures_written = True
        misses = []
        for figure, (value, bound, detail) in self.figures.items():
            outcome = judge(test, build, figure, value, bound)
            record(outcome)
            text = f"{figure} {format_value(value)} against {'no bound' if bound is None else format_value(bound)}"
            if outcome.status == "measured":
                log.info("measured, no bound stated: %s %s, worst %s", figure, format_value(value), detail)
            elif outcome.status == "fail":
                misses.append(f"{text} ({detail})")
                log.error("TARGET MISSED %s on %s: %s, worst %s", test, build, text, detail)
            elif outcome.status == "known":
                log.warning("known miss %s on %s: %s, worst %s (%s)", test, build, text, detail, known_miss(test, build, figure).reason)
            elif outcome.status == "listed-pass":
                log.error(
                    "LISTED KNOWN MISS NOW PASSES: %s on %s, %s. Remove its row from KNOWN_MISSES.", test, build, text
                )
            else:
                log.info("target met: %s", text)
        if misses:
            raise TargetMiss(f"{test} on {build} missed: " + "; ".join(misses))

    async def finish(self) -> None:
        await self.settle()
        self.report()
        self.raise_error()
        self.cover.review(self.scoreboard.history, self.reinits, self.status_setups)
        self._cover_reinits()
        self._cover_contention()
        tkv_cover.save(self.name)
        rows = [name for name, hits in tkv_cover.COVERAGE.hits.items() if name.startswith("review.") and hits > self.cover_from.get(name, 0)]
        self.dut._log.info("review cover points hit by %s: %s", self.test_name, " ".join(rows) if rows else "none")
        self.measure_latencies()
        self.check_figures()
        if self.init_misses:
            raise TestbenchError(f"initialization missed its time {len(self.init_misses)} times, first: {self.init_misses[0]}")
