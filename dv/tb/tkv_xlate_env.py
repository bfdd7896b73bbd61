"""Top-level cocotb environment of the block-table translation unit."""

from __future__ import annotations

import bisect
import functools
import os
import random
import types
from collections import deque
from dataclasses import dataclass
from typing import Optional

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Lock, ReadOnly, RisingEdge

from overlap import format_overlap, overlap_shares
from tkv_apb import RegisterPort
from tkv_env import TestbenchError, TargetMiss
from tkv_xlate_axi import AxiProtocolError, AxiReadSubordinate, Beat
from tkv_xlate_config import THROUGHPUT_RSP_DEPTH, XlateBuild, current
from tkv_xlate_model import (
    ID_VALUE,
    INV_DONE_BOUND,
    PAGE_W,
    REG_CMD,
    REG_CNT_BUS_ERROR,
    REG_CNT_HIT,
    REG_CNT_LOOKUP,
    REG_CNT_MERGE,
    REG_CNT_MISS,
    REG_CTRL,
    REG_DIR_INDEX,
    REG_ERR_DROPPED,
    REG_ERR_LEVEL,
    REG_ID,
    REG_INV_BLOCK,
    REG_PARAMS,
    REG_STATUS,
    REG_TLB_PARAMS,
    STATUS_BUSY,
    STATUS_IDLE,
    CmdOp,
    ErrKind,
    InvKind,
    Lookup,
    ModelError,
    Params,
    Read,
    Status,
    XlateModel,
    command_word,
    mask,
    pair_address,
    write_entry_fields,
)

CLOCK_PERIOD_NS = 2
STATUS_W = 3
INV_KIND_W = 2

# Bounds of the specification
HIT_LATENCY = 6
MISS_OVER_READ = 8
AR_AFTER_ACCEPT = 5
MERGED_AFTER_BEAT = 3
READ_DONE_BOUND = 6

# Outputs that the reset clears one cycle after the first low edge, and the
# ones that follow a cycle later
RESET_FIRST = ("o_lk_ready", "o_lr_valid", "o_inv_ready", "o_inv_done", "o_axi_arvalid")
RESET_SECOND = ("o_irq", "o_pslverr")
FIRST_ACCEPT_AFTER_RELEASE = 2
APB_AFTER_RELEASE = 2

# A lookup that waits this long with its port taking responses is taken as hung
HANG_CYCLES = 5000

# Table bases, one region per sequence with room for the largest table
TABLE_STRIDE_SHIFT = 24

# Soak runs outside CI. TKV_XLATE_SEEDS=first:count runs every seeded random
# test once per seed in place of its fixed seed, and TKV_XLATE_LENGTH scales
# its lookups. TKV_XLATE_COUNTS names a file that gets one line of traffic
# counts per test.
SEEDS_VARIABLE = "TKV_XLATE_SEEDS"
LENGTH_VARIABLE = "TKV_XLATE_LENGTH"
COUNTS_VARIABLE = "TKV_XLATE_COUNTS"

# Cycles from acceptance through resolve of a lookup picked at once
RESOLVE_AFTER_ACCEPT = 4


def packed(values: list[int], width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= (value & mask(width)) << (width * index)
    return word


def field_of(word: int, index: int, width: int) -> int:
    return word >> (width * index) & mask(width)


@dataclass
class Ticket:
    """One lookup from presentation to its checked response."""

    port: int
    seq: int
    block: int
    gap: int = 0
    tag: int = -1
    present_cycle: Optional[int] = None
    accept_cycle: Optional[int] = None
    shown_cycle: Optional[int] = None
    taken_cycle: Optional[int] = None
    status: Optional[int] = None
    page: int = 0
    lookup: Optional[Lookup] = None
    discarded: bool = False

    @property
    def done(self) -> bool:
        return self.taken_cycle is not None or self.discarded

    @property
    def latency(self) -> int:
        return self.shown_cycle - self.accept_cycle

    def describe(self) -> str:
        return f"lookup tag {self.tag} of ({self.seq}, {self.block}) on port {self.port}"


@dataclass
class InvTicket:
    kind: int
    seq: int = 0
    block: int = 0
    present_cycle: Optional[int] = None
    accept_cycle: Optional[int] = None
    done_cycle: Optional[int] = None
    discarded: bool = False

    @property
    def done(self) -> bool:
        return self.done_cycle is not None or self.discarded


class LookupDriver:
    def __init__(self, port: int, rng: random.Random, tag_w: int):
        self.port = port
        self.rng = rng
        self.tag_w = tag_w
        self.queue: deque[Ticket] = deque()
        self.current: Optional[Ticket] = None
        self.wait = 0
        self.free_tags = set(range(1 << tag_w))

    def submit(self, ticket: Ticket) -> Ticket:
        self.queue.append(ticket)
        return ticket

    def clear(self) -> list[Ticket]:
        dropped = list(self.queue) + ([self.current] if self.current is not None else [])
        self.queue.clear()
        self.current = None
        self.wait = 0
        self.free_tags = set(range(1 << self.tag_w))
        return dropped

    @property
    def busy(self) -> bool:
        return self.current is not None or bool(self.queue)

    def present(self) -> Optional[Ticket]:
        if self.current is None:
            if not self.queue:
                return None
            if self.wait < self.queue[0].gap:
                self.wait += 1
                return None
            if not self.free_tags:
                return None
            self.current = self.queue.popleft()
            self.wait = 0
            self.current.tag = self.rng.choice(sorted(self.free_tags))
            self.free_tags.discard(self.current.tag)
        return self.current

    def accepted(self) -> None:
        self.current = None


class ResponseMonitor:
    def __init__(self, port: int, rng: random.Random):
        self.port = port
        self.rng = rng
        self.ready_probability = 1.0
        # A consumer that never takes its responses
        self.stalled = False
        self.shown: Optional[tuple[int, int, int, int]] = None

    def choose_ready(self) -> int:
        if self.stalled:
            return 0
        return int(self.rng.random() < self.ready_probability)


class InvDriver:
    def __init__(self):
        self.queue: deque[InvTicket] = deque()
        self.current: Optional[InvTicket] = None
        self.open: deque[InvTicket] = deque()

    def clear(self) -> None:
        for ticket in list(self.queue) + list(self.open) + ([self.current] if self.current else []):
            ticket.discarded = True
        self.queue.clear()
        self.open.clear()
        self.current = None

    def present(self) -> Optional[InvTicket]:
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
        return self.current


class XlateRegisterPort(RegisterPort):
    """The allocator's APB master, without its watch of the allocator's ready."""

    async def _sample(self) -> None:
        return None


@dataclass
class ApbSetup:
    cycle: int
    address: int
    write: bool
    expectation: object = None


@dataclass
class Figure:
    value: float
    bound: Optional[float]
    higher_is_better: bool
    detail: str


class XlateEnv:
    """Clock, reset, lookup and invalidation agents, the AXI subordinate,
    the scoreboard against the model, the watchdog and the figures."""

    test_name = "unnamed"

    def __init__(self, dut, seed: int, budget: int):
        self.dut = dut
        self.seed = seed
        self.build: XlateBuild = current()
        self.params: Params = self.build.params
        self.rng = random.Random(seed)
        self.budget = budget
        self.cycle = 0
        self.error: Optional[BaseException] = None
        self.model = XlateModel(self.params)
        self.memory = self.model.memory

        params = self.params
        self.drivers = [LookupDriver(p, random.Random(self.rng.random()), params.tag_w) for p in range(params.num_ports)]
        self.monitors = [ResponseMonitor(p, random.Random(self.rng.random())) for p in range(params.num_ports)]
        self.inv = InvDriver()
        self.axi = AxiReadSubordinate(dut, params, self.memory, random.Random(self.rng.random()))
        self.axi.on_ar = self._on_ar
        self.axi.on_beat = self._on_beat
        self.axi.check_attributes = self.model.check_ar_attributes
        self.unanswered: list[dict[int, Ticket]] = [dict() for _ in range(params.num_ports)]
        self.history: list[Ticket] = []
        self.inv_history: list[InvTicket] = []

        # Reset sequencing. Reset is held from time zero, so no edge sees the
        # random initial state out of reset.
        self.reset_cycles = 3
        self.resets = 0
        self.in_reset = False
        self.reset_edge: Optional[int] = None
        self.release_cycle: Optional[int] = None
        self.apb_from = 0

        # APB, reused from the allocator's testbench
        self.apb = types.SimpleNamespace(lock=Lock())
        self.apb_setup: Optional[ApbSetup] = None
        self.regs = XlateRegisterPort(self, self.rng.randrange(1 << 30))

        # APB command sequences under way, which hold back random invalidations
        self.commands_active = 0
        self.pulse_cycle: Optional[int] = None
        self.cmd_access_cycle: Optional[int] = None
        self.figures: dict[str, Figure] = {}
        self.last_progress = 0

        dut.i_rst_n.value = 0
        dut.i_lk_valid.value = 0
        dut.i_lk_tag.value = 0
        dut.i_lk_seq.value = 0
        dut.i_lk_block.value = 0
        dut.i_lr_ready.value = 0
        dut.i_inv_valid.value = 0
        dut.i_inv_kind.value = 0
        dut.i_inv_seq.value = 0
        dut.i_inv_block.value = 0
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0
        dut.i_paddr.value = 0
        dut.i_pwdata.value = 0
        dut.i_pstrb.value = 0
        dut.i_pprot.value = 0

    # Bring-up

    @classmethod
    async def create(cls, dut, seed: int, budget: int = 20000, name: str = "") -> "XlateEnv":
        if name:
            cls.test_name = name
        env = cls(dut, seed, budget)
        Clock(dut.i_clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        env._task = cocotb.start_soon(env._run())
        await env._wait_release()
        await env.check_identity()
        return env

    async def reset(self, cycles: int = 3) -> None:
        """Synchronous reset, applied at the next falling edge."""
        self.budget += cycles + 10
        self.resets += 1
        self.reset_cycles = cycles
        await self._wait_release()

    async def _wait_release(self) -> None:
        while self.reset_cycles > 0 or self.in_reset or self.release_cycle is None:
            await RisingEdge(self.dut.i_clk)
            self.raise_error()
        while self.cycle < self.release_cycle + FIRST_ACCEPT_AFTER_RELEASE:
            await RisingEdge(self.dut.i_clk)
            self.raise_error()

    def _apply_reset(self) -> None:
        if not self.in_reset or self.reset_edge is None:
            self.reset_edge = self.cycle
            for driver in self.drivers:
                for ticket in driver.clear():
                    ticket.discarded = True
            for port in self.unanswered:
                for ticket in port.values():
                    ticket.discarded = True
                port.clear()
            for monitor in self.monitors:
                monitor.shown = None
            self.inv.clear()
            self.axi.reset()
            self.apb_setup = None
        self.in_reset = True
        self.dut.i_rst_n.value = 0
        self.reset_cycles -= 1

    def _release_reset(self) -> None:
        self.dut.i_rst_n.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle
        self.apb_from = self.cycle + APB_AFTER_RELEASE
        # Invalidation 0 is the first edge with i_rst_n sampled high
        self.model.reset(self.cycle)
        self.last_progress = self.cycle

    async def wait_apb(self) -> None:
        while self.in_reset or self.release_cycle is None or self.cycle < self.apb_from - 1:
            await RisingEdge(self.dut.i_clk)

    async def check_identity(self) -> None:
        identity, params, tlb = await self.regs.read_many([REG_ID, REG_PARAMS, REG_TLB_PARAMS])
        if identity != ID_VALUE:
            self.fail(f"ID reads 0x{identity:08x}, not 0x{ID_VALUE:08x}")
        if params != self.params.params_reg() or tlb != self.params.tlb_params_reg():
            self.fail(
                f"PARAMS 0x{params:08x} and TLB_PARAMS 0x{tlb:08x} do not match build {self.build.name} "
                f"(0x{self.params.params_reg():08x}, 0x{self.params.tlb_params_reg():08x})"
            )

    # Cycle loop

    async def _run(self) -> None:
        try:
            await self._loop()
        except Exception as error:
            if self.error is None:
                self.error = error
            self.dut._log.error("seed %d: %s", self.seed, error)

    async def _loop(self) -> None:
        dut = self.dut
        params = self.params
        falling = FallingEdge(dut.i_clk)
        settle = ReadOnly()
        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.budget:
                raise TestbenchError(f"cycle watchdog: the budget of {self.budget} cycles is used up")

            if self.reset_cycles > 0:
                self._apply_reset()
            elif self.in_reset:
                self._release_reset()

            lk_ready_before = dut.o_lk_ready.value
            inv_ready_before = dut.o_inv_ready.value

            # Drive
            presented: list[Optional[Ticket]] = [None] * params.num_ports
            valid = ready = 0
            tags, seqs, blocks = [0] * params.num_ports, [0] * params.num_ports, [0] * params.num_ports
            if not self.in_reset:
                for port, driver in enumerate(self.drivers):
                    ticket = driver.present()
                    if ticket is not None:
                        presented[port] = ticket
                        if ticket.present_cycle is None:
                            ticket.present_cycle = cycle
                        valid |= 1 << port
                        tags[port], seqs[port], blocks[port] = ticket.tag, ticket.seq, ticket.block
                    else:
                        tags[port] = self.rng.getrandbits(params.tag_w)
                        seqs[port] = self.rng.getrandbits(params.seq_w)
                        blocks[port] = self.rng.getrandbits(params.block_w)
                    ready |= self.monitors[port].choose_ready() << port
            dut.i_lk_valid.value = valid
            dut.i_lk_tag.value = packed(tags, params.tag_w)
            dut.i_lk_seq.value = packed(seqs, params.seq_w)
            dut.i_lk_block.value = packed(blocks, params.block_w)
            dut.i_lr_ready.value = ready

            inv_ticket = None if self.in_reset else self.inv.present()
            if inv_ticket is not None:
                if inv_ticket.present_cycle is None:
                    inv_ticket.present_cycle = cycle
                dut.i_inv_valid.value = 1
                dut.i_inv_kind.value = inv_ticket.kind
                dut.i_inv_seq.value = inv_ticket.seq & mask(params.seq_w)
                dut.i_inv_block.value = inv_ticket.block & mask(params.block_w)
            else:
                dut.i_inv_valid.value = 0
            self.axi.drive(cycle, self.in_reset)

            await settle

            try:
                if self._check_reset(cycle):
                    self.axi.sample(cycle, True)
                    continue
                self._check_registered("o_lk_ready", lk_ready_before)
                self._check_registered("o_inv_ready", inv_ready_before)
                self._responses(cycle, ready)
                self._done(cycle)
                self._takes(cycle, ready)
                self._apb(cycle)
                self._invalidations(cycle, inv_ticket)
                self._lookups(cycle, presented, valid)
                self.axi.sample(cycle, False)
                self._irq(cycle)
                self.model.end_edge(cycle)
                self._watchdog(cycle)
            except (ModelError, AxiProtocolError) as error:
                raise TestbenchError(f"cycle {cycle}: {error}") from error

    def _check_reset(self, cycle: int) -> bool:
        """Outputs in and just after reset. Returns True while the unit is in reset."""
        dut = self.dut
        if self.reset_edge is None:
            return self.in_reset
        since = cycle - self.reset_edge
        if since == 0:
            return True
        # No acceptance before H + 2, where H is the release edge
        if not self.in_reset and cycle >= self.release_cycle + FIRST_ACCEPT_AFTER_RELEASE:
            self.reset_edge = None
            return False
        names = RESET_FIRST + (RESET_SECOND if since >= 2 else ())
        for name in names:
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                raise TestbenchError(f"{name} is {value} in cycle {cycle}, {since} cycles after the first edge with i_rst_n low")
        # An idle slave may hold PREADY at either value, but not unknown
        if since >= 2 and not dut.o_pready.value.is_resolvable:
            raise TestbenchError(f"o_pready is unknown in cycle {cycle}, {since} cycles after the first edge with i_rst_n low")
        return True

    def _check_registered(self, name: str, before) -> None:
        after = getattr(self.dut, name).value
        if not after.is_resolvable:
            raise TestbenchError(f"{name} is unknown in cycle {self.cycle}")
        if before.is_resolvable and int(before) != int(after):
            raise TestbenchError(f"{name} changed within cycle {self.cycle} with the inputs of that cycle, so it is not from a register")

    def _responses(self, cycle: int, ready: int) -> None:
        dut = self.dut
        params = self.params
        valid = dut.o_lr_valid.value
        if not valid.is_resolvable:
            raise TestbenchError(f"o_lr_valid is unknown in cycle {cycle}")
        valid = int(valid)
        if not valid:
            for monitor in self.monitors:
                if monitor.shown is not None:
                    raise TestbenchError(f"o_lr_valid of port {monitor.port} fell in cycle {cycle} before its response was taken")
            return
        tags, statuses, pages = dut.o_lr_tag.value, dut.o_lr_status.value, dut.o_lr_page.value
        for port, monitor in enumerate(self.monitors):
            if not valid >> port & 1:
                if monitor.shown is not None:
                    raise TestbenchError(f"o_lr_valid of port {port} fell in cycle {cycle} before its response was taken")
                continue
            for name, value in (("o_lr_tag", tags), ("o_lr_status", statuses), ("o_lr_page", pages)):
                if not value.is_resolvable:
                    raise TestbenchError(f"{name} is unknown in cycle {cycle} with o_lr_valid of port {port} high")
            tag = field_of(int(tags), port, params.tag_w)
            status = field_of(int(statuses), port, STATUS_W)
            page = field_of(int(pages), port, PAGE_W)
            if monitor.shown is not None:
                if monitor.shown[1:] != (tag, status, page):
                    raise TestbenchError(f"response of port {port} changed in cycle {cycle} before it was taken")
                continue
            monitor.shown = (cycle, tag, status, page)
            ticket = self.unanswered[port].get(tag)
            if ticket is None:
                raise TestbenchError(f"response tag {tag} on port {port} in cycle {cycle} matches no unanswered lookup")
            ticket.shown_cycle = cycle
            ticket.status = status
            ticket.page = page
            self.model.show_response(cycle, port, tag, status, page)

    def _takes(self, cycle: int, ready: int) -> None:
        for port, monitor in enumerate(self.monitors):
            if monitor.shown is None or not ready >> port & 1:
                continue
            _, tag, _, _ = monitor.shown
            monitor.shown = None
            ticket = self.unanswered[port].pop(tag)
            ticket.taken_cycle = cycle
            self.drivers[port].free_tags.add(tag)
            self.model.take_response(cycle, port, tag)
            self.last_progress = cycle

    def _done(self, cycle: int) -> None:
        done = self.dut.o_inv_done.value
        if not done.is_resolvable:
            raise TestbenchError(f"o_inv_done is unknown in cycle {cycle}")
        if not int(done):
            return
        inv = self.model.inv_done(cycle)
        if not self.inv.open:
            raise TestbenchError(f"o_inv_done in cycle {cycle} with no invalidation of the channel open")
        ticket = self.inv.open.popleft()
        ticket.done_cycle = cycle
        self.pulse_cycle = cycle
        start = inv.accept_edge if inv.older_handshake is None else max(inv.accept_edge, inv.older_handshake)
        self.measure(
            "invalidation done after last older answer",
            cycle - start,
            INV_DONE_BOUND,
            False,
            f"{inv.describe()}, last older handshake at {inv.older_handshake}",
        )
        self.last_progress = cycle

    def _apb(self, cycle: int) -> None:
        dut = self.dut
        psel = int(dut.i_psel.value)
        penable = int(dut.i_penable.value)
        if not psel:
            self.apb_setup = None
            return
        write = bool(int(dut.i_pwrite.value))
        address = int(dut.i_paddr.value)
        if not penable:
            setup = ApbSetup(cycle, address, write)
            if not write:
                setup.expectation = self.model.expect_read(cycle, address)
            self.apb_setup = setup
            return
        setup = self.apb_setup
        self.apb_setup = None
        if setup is None or setup.cycle != cycle - 1 or setup.address != address or setup.write != write:
            raise TestbenchError(f"APB access phase in cycle {cycle} without its setup phase in the cycle before")
        pready = dut.o_pready.value
        if not pready.is_resolvable or int(pready) != 1:
            raise TestbenchError(f"o_pready is {pready} in the access cycle {cycle}, and every access completes at once")
        error = int(dut.o_pslverr.value)
        if write:
            data = int(dut.i_pwdata.value)
            strobe = int(dut.i_pstrb.value)
            if address == REG_CMD:
                self.cmd_access_cycle = cycle
                if int(dut.o_inv_ready.value):
                    raise TestbenchError(f"o_inv_ready is high in the access cycle {cycle} of a write to CMD")
            self.model.apb_write(cycle, address, data, strobe, error)
        else:
            value = int(dut.o_prdata.value)
            self.model.judge_read(setup.cycle, address, setup.expectation, value, error)

    def _invalidations(self, cycle: int, ticket: Optional[InvTicket]) -> None:
        ready = int(self.dut.o_inv_ready.value)
        model_inv = self.model.in_progress
        if ready and model_inv is not None and model_inv.source == "channel" and cycle > model_inv.accept_edge:
            raise TestbenchError(f"o_inv_ready is high in cycle {cycle} while {model_inv.describe()}")
        if ready and self.model.command_edge is not None and cycle == self.model.command_edge + 1:
            raise TestbenchError(f"o_inv_ready is high in cycle {cycle}, the cycle after a command was accepted")
        # BUSY reads 0 in the pulse cycle, so only a CMD write can hold ready low there
        if not ready and self.pulse_cycle == cycle and self.cmd_access_cycle != cycle:
            raise TestbenchError(f"o_inv_ready is low in cycle {cycle}, the cycle of an o_inv_done pulse, with no CMD write in its access cycle")
        if ticket is None or not ready:
            return
        ticket.accept_cycle = cycle
        self.model.accept_invalidation(cycle, ticket.kind, ticket.seq, ticket.block)
        self.inv.current = None
        self.inv.open.append(ticket)
        self.inv_history.append(ticket)
        self.last_progress = cycle

    def _lookups(self, cycle: int, presented: list[Optional[Ticket]], valid: int) -> None:
        ready = int(self.dut.o_lk_ready.value)
        for port, ticket in enumerate(presented):
            if ticket is None or not ready >> port & 1:
                continue
            ticket.accept_cycle = cycle
            ticket.lookup = self.model.accept_lookup(cycle, port, ticket.tag, ticket.seq, ticket.block)
            self.unanswered[port][ticket.tag] = ticket
            self.drivers[port].accepted()
            self.history.append(ticket)
            self.last_progress = cycle

    def _on_ar(self, cycle: int, arid: int, address: int, present: Optional[int]) -> None:
        self.model.ar_handshake(cycle, arid, address, present)

    def _on_beat(self, beat: Beat) -> None:
        self.model.r_beat(beat.cycle, beat.rid, beat.data, beat.resp, beat.last)

    def _irq(self, cycle: int) -> None:
        value = self.dut.o_irq.value
        if not value.is_resolvable:
            raise TestbenchError(f"o_irq is unknown in cycle {cycle}")
        expected = self.model.irq_expected(cycle)
        if expected is not None and bool(int(value)) != expected:
            raise TestbenchError(f"o_irq is {int(value)} in cycle {cycle}, and IRQ_STATUS and IRQ_ENABLE of the cycle before give {int(expected)}")

    def _watchdog(self, cycle: int) -> None:
        waiting = [
            ticket
            for port, tickets in enumerate(self.unanswered)
            for ticket in tickets.values()
            if not self.monitors[port].stalled
        ]
        if waiting and cycle - self.last_progress > HANG_CYCLES:
            oldest = min(waiting, key=lambda t: t.accept_cycle)
            raise TestbenchError(
                f"cycle watchdog: no progress for {HANG_CYCLES} cycles, oldest unanswered {oldest.describe()} accepted at cycle {oldest.accept_cycle}"
            )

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

    async def until(self, predicate, limit: int = HANG_CYCLES, what: str = "condition") -> None:
        start = self.cycle
        while not predicate():
            if self.cycle - start > limit:
                self.fail(f"{what} not reached within {limit} cycles")
            await RisingEdge(self.dut.i_clk)
            self.raise_error()

    def base_of(self, seq: int) -> int:
        """Table base of a sequence, inside ADDR_W and 64-byte aligned."""
        stride_shift = min(TABLE_STRIDE_SHIFT, self.params.addr_w - self.params.seq_w)
        return (seq << stride_shift) & mask(self.params.addr_w)

    def map(self, seq: int, block: int, page: int, base: Optional[int] = None) -> None:
        self.memory.map(self.base_of(seq) if base is None else base, block, page)

    def unmap(self, seq: int, block: int, base: Optional[int] = None) -> None:
        self.memory.unmap(self.base_of(seq) if base is None else base, block)

    def address_of(self, seq: int, block: int, base: Optional[int] = None) -> int:
        return pair_address(self.params, self.base_of(seq) if base is None else base, block)

    def lookup(self, port: int, seq: int, block: int, gap: int = 0) -> Ticket:
        return self.drivers[port].submit(Ticket(port, seq & mask(self.params.seq_w), block & mask(self.params.block_w), gap))

    def invalidate(self, kind: int, seq: int = 0, block: int = 0) -> InvTicket:
        ticket = InvTicket(kind, seq, block)
        self.inv.queue.append(ticket)
        return ticket

    def set_ready(self, port: int, probability: float) -> None:
        self.monitors[port].ready_probability = probability

    def stall(self, port: int, stalled: bool = True) -> None:
        self.monitors[port].stalled = stalled

    def busy(self) -> bool:
        return any(d.busy for d in self.drivers) or any(self.unanswered) or bool(self.inv.queue or self.inv.open or self.inv.current)

    async def settle(self, limit: int = HANG_CYCLES) -> None:
        """Wait until every lookup and invalidation is answered and taken."""
        await self.until(lambda: not self.busy(), limit * 4, "every lookup and invalidation answered")

    async def wait_inv(self, ticket: InvTicket) -> None:
        await self.until(lambda: ticket.done, HANG_CYCLES, "the invalidation's done")

    # Registers

    async def write_ctrl(self, enable: bool, arcache: int = 0x3, arprot: int = 0) -> None:
        await self.regs.write(REG_CTRL, int(enable) | (arcache & 0xF) << 4 | (arprot & 7) << 8)

    async def wait_command(self, issued: int) -> tuple[int, int]:
        """Poll STATUS back to back after a command whose access cycle is
        issued. Returns the setup cycles of the last read with BUSY 1 and
        of the first with BUSY 0."""
        last_busy = issued
        while True:
            transfer = await self.regs.access(REG_STATUS)
            if transfer.error:
                self.fail(f"STATUS read returned PSLVERR at cycle {transfer.cycle}")
            if not transfer.value & STATUS_BUSY:
                return last_busy, transfer.cycle - 1
            last_busy = transfer.cycle - 1
            if transfer.cycle - issued > HANG_CYCLES:
                self.fail(f"STATUS.BUSY still reads 1 {HANG_CYCLES} cycles after the command of cycle {issued}")

    async def quiet_channel(self) -> None:
        """Wait until no invalidation of the channel is queued or in progress,
        because BUSY refuses the command registers meanwhile."""
        await self.until(lambda: not (self.inv.queue or self.inv.open or self.inv.current), HANG_CYCLES, "the channel's invalidations done")

    async def command(self, op: CmdOp, kind: int = 0, seq: Optional[int] = None, block: Optional[int] = None) -> tuple[int, int, int]:
        """A command with its index and block, then BUSY polled to 0.
        Returns the access cycle of the CMD write and the two poll cycles."""
        self.commands_active += 1
        try:
            await self.quiet_channel()
            if seq is not None:
                await self.regs.write(REG_DIR_INDEX, seq)
            if block is not None:
                await self.regs.write(REG_INV_BLOCK, block)
            transfer = await self.regs.write(REG_CMD, command_word(op, kind))
            last_busy, first_idle = await self.wait_command(transfer.cycle)
        finally:
            self.commands_active -= 1
        return transfer.cycle, last_busy, first_idle

    async def write_directory(self, seq: int, capacity: int, enabled: bool = True, base: Optional[int] = None) -> tuple[int, int, int]:
        """A WRITE command, returning what command returns."""
        base = self.base_of(seq) if base is None else base
        self.commands_active += 1
        try:
            await self.quiet_channel()
            await self.regs.write(REG_DIR_INDEX, seq)
            for address, value in write_entry_fields(self.params, base, capacity, enabled):
                await self.regs.write(address, value)
            return await self.command(CmdOp.WRITE)
        finally:
            self.commands_active -= 1

    async def wait_idle(self) -> None:
        start = self.cycle
        while not (await self.regs.read(REG_STATUS)) & STATUS_IDLE:
            if self.cycle - start > HANG_CYCLES:
                self.fail(f"STATUS.IDLE still reads 0 {HANG_CYCLES} cycles after the last response")

    async def check_counters(self) -> dict[str, int]:
        """The five counters at idle, against the model's counts and identities."""
        await self.settle()
        await self.wait_idle()
        values = await self.regs.read_many([REG_CNT_LOOKUP, REG_CNT_HIT, REG_CNT_MISS, REG_CNT_MERGE, REG_CNT_BUS_ERROR])
        named = dict(zip(("lookup", "hit", "miss", "merge", "bus_error"), values))
        try:
            self.model.check_counters(named)
        except ModelError as error:
            self.fail(str(error))
        return named

    async def check_log_identity(self) -> None:
        counters = await self.check_counters()
        level, dropped = await self.regs.read_many([REG_ERR_LEVEL, REG_ERR_DROPPED])
        try:
            self.model.check_log_identity(level, dropped, counters["bus_error"])
        except ModelError as error:
            self.fail(str(error))

    async def start(self, sequences: dict[int, int], enable: bool = True) -> None:
        """Directory entries as sequence to capacity, then CTRL.ENABLE."""
        for seq, capacity in sequences.items():
            await self.write_directory(seq, capacity)
        await self.write_ctrl(enable)

    # Figures

    def measure(self, name: str, value: float, bound: Optional[float], higher_is_better: bool, detail: str) -> None:
        previous = self.figures.get(name)
        if previous is not None:
            worse = value < previous.value if higher_is_better else value > previous.value
            if not worse:
                return
        self.figures[name] = Figure(value, bound, higher_is_better, detail)

    def is_hit(self, ticket: Ticket) -> bool:
        """OK with no beat of its pair between acceptance and response, so from the TLB."""
        if ticket.status != Status.OK or ticket.lookup is None:
            return False
        addresses = self.model.legal_addresses(ticket.lookup)
        for read in self.model.reads:
            if read.address in addresses and read.r_edge is not None and ticket.accept_cycle < read.r_edge < ticket.shown_cycle:
                return False
        return True

    def measure_hits(self, tickets: list[Ticket], figure: str = "hit latency") -> list[int]:
        """Hit latency of the given lookups, which the test has picked so that
        each is picked at the edge after its acceptance."""
        latencies = []
        for ticket in tickets:
            if ticket.discarded or ticket.shown_cycle is None:
                continue
            if not self.is_hit(ticket) and ticket.status not in (Status.SEQ_OFF, Status.RANGE):
                continue
            latencies.append(ticket.latency)
            self.measure(figure, ticket.latency, HIT_LATENCY, False, f"{ticket.describe()} accepted at cycle {ticket.accept_cycle}")
        if latencies:
            self.measure(figure + " spread", max(latencies) - min(latencies), 0, False, f"{len(latencies)} hits from {min(latencies)} to {max(latencies)} cycles")
        else:
            self.fail(f"{figure}: none of the {len(tickets)} lookups was a hit")
        return latencies

    def measure_misses(self, tickets: list[Ticket]) -> list[int]:
        """Latency beyond the read's own, for misses that found a free MSHR."""
        extras = []
        for ticket in tickets:
            read = ticket.lookup.from_read if ticket.lookup is not None else None
            if read is None or read.r_edge is None or not ticket.accept_cycle < read.r_edge:
                self.fail(f"{ticket.describe()} was meant to miss but was not answered from a read after its acceptance")
            memory = read.r_edge - read.ar_edge
            extra = ticket.latency - memory
            extras.append(extra)
            self.measure(
                "miss latency beyond the read",
                extra,
                MISS_OVER_READ,
                False,
                f"{ticket.describe()} accepted at cycle {ticket.accept_cycle}, AR at {read.ar_edge}, R at {read.r_edge}, valid at {ticket.shown_cycle}",
            )
        return extras

    def measure_throughput(self, tickets: list[Ticket], figure: str) -> None:
        """Acceptances of sustained lookups with valid held high, against
        W - 2 * NUM_PORTS in the window from the first presentation to the
        last acceptance. The bound is stated at the default RSP_DEPTH."""
        accepted = [t.accept_cycle for t in tickets if t.accept_cycle is not None]
        if len(accepted) < 2:
            self.fail(f"{figure}: too few lookups accepted to measure")
        ports = len({t.port for t in tickets})
        window = max(accepted) - min(t.present_cycle for t in tickets) + 1
        short = window - len(accepted)
        if self.params.rsp_depth < THROUGHPUT_RSP_DEPTH:
            self.dut._log.info(
                "%s not judged: %d of %d cycles short, the bound needs %d response entries a port and this build has %d",
                figure,
                short,
                window,
                THROUGHPUT_RSP_DEPTH,
                self.params.rsp_depth,
            )
            return
        bound = 0 if ports == 1 else 2 * self.params.num_ports
        self.measure(figure, short, bound, False, f"{len(accepted)} lookups on {ports} ports over {window} cycles")

        # Every window inside the span in which each port under test holds valid high
        by_port: dict[int, list[Ticket]] = {}
        for ticket in tickets:
            by_port.setdefault(ticket.port, []).append(ticket)
        first = max(min(t.present_cycle for t in group) for group in by_port.values())
        last = min(max(t.accept_cycle for t in group if t.accept_cycle is not None) for group in by_port.values())
        per_cycle: dict[int, int] = {}
        for cycle in accepted:
            per_cycle[cycle] = per_cycle.get(cycle, 0) + 1
        worst, worst_end = 0, first
        lowest = running = 0
        for cycle in range(first, last + 1):
            running += 1 - per_cycle.get(cycle, 0)
            if running - lowest > worst:
                worst, worst_end = running - lowest, cycle
            lowest = min(lowest, running)
        self.measure(
            figure + ", worst window",
            worst,
            bound,
            False,
            f"window ending at cycle {worst_end} of the span from {first} to {last} with {ports} ports valid",
        )

    def check_figures(self) -> None:
        log = self.dut._log
        misses = []
        lines = []
        for name, figure in sorted(self.figures.items()):
            if figure.bound is None:
                status = "measured"
            elif figure.higher_is_better:
                status = "pass" if figure.value >= figure.bound else "fail"
            else:
                status = "pass" if figure.value <= figure.bound else "fail"
            lines.append(f"{self.test_name}\t{self.build.name}\t{name}\t{figure.value}\t{figure.bound}\t{status}")
            text = f"{name} {figure.value} against {figure.bound}"
            if status == "fail":
                misses.append(f"{text} ({figure.detail})")
                log.error("TARGET MISSED %s on %s: %s, worst %s", self.test_name, self.build.name, text, figure.detail)
            else:
                log.info("%s: %s, worst %s", status, text, figure.detail)
        path = os.environ.get("TKV_RESULTS")
        if path and lines:
            with open(path, "a", encoding="ascii") as results:
                results.write("\n".join(lines) + "\n")
        if misses:
            raise TargetMiss(f"{self.test_name} on {self.build.name} missed: " + "; ".join(misses))

    def port_contention(self) -> dict[int, float]:
        """Share of time with 1 to NUM_PORTS ports holding lookups in flight,
        each port's lookup lifetimes merged into its busy spans."""
        spans = []
        for port in range(self.params.num_ports):
            lifetimes = sorted((t.accept_cycle, t.taken_cycle) for t in self.history if t.port == port and t.taken_cycle is not None)
            for start, end in lifetimes:
                if spans and spans[-1][2] == port and start <= spans[-1][1]:
                    spans[-1] = (spans[-1][0], max(end, spans[-1][1]), port)
                else:
                    spans.append((start, end, port))
        return overlap_shares([(start, end) for start, end, _ in spans], max_level=self.params.num_ports)

    def check_hit_order(self) -> None:
        """Hits and directory answers complete 3 edges after their pick, and a
        port picks in acceptance order and shows the oldest completed pick
        first, so among them a port's responses keep acceptance order."""
        for port in range(self.params.num_ports):
            fixed = [
                t
                for t in self.history
                if t.port == port and t.shown_cycle is not None and not t.discarded
                and (t.status in (Status.SEQ_OFF, Status.RANGE) or self.is_hit(t))
            ]
            fixed.sort(key=lambda t: t.accept_cycle)
            for older, newer in zip(fixed, fixed[1:]):
                if newer.shown_cycle <= older.shown_cycle:
                    self.fail(
                        f"{newer.describe()} accepted at {newer.accept_cycle} was shown at {newer.shown_cycle}, "
                        f"not after {older.describe()} accepted at {older.accept_cycle} and shown at {older.shown_cycle}"
                    )

    async def finish(self, counters: bool = True, reach: Optional[dict[str, int]] = None) -> None:
        await self.settle()
        self.raise_error()
        self.check_hit_order()
        answered = [t for t in self.history if t.taken_cycle is not None]
        self.dut._log.info("%s on %s: %d lookups answered over %d cycles", self.test_name, self.build.name, len(answered), self.cycle)
        if answered:
            self.dut._log.info("ports with lookups in flight, %s", format_overlap(self.port_contention()))
        named = await self.check_counters() if counters else None
        counts = self.report_traffic(named)
        short = [f"{name} {counts[name]} (at least {least})" for name, least in (reach or {}).items() if counts[name] < least]
        if short:
            self.fail(f"{self.test_name} on {self.build.name}: the traffic fell short of what the test is for: " + ", ".join(short))
        self.check_figures()

    # Traffic counts

    def mshrs_held(self) -> list[int]:
        """Reads held in every cycle, from the cycle that presents a read on
        AR to the cycle of its R beat. An MSHR allocated but not yet presented
        is not seen at the ports, so this is a lower bound on busy MSHRs."""
        held = [0] * (self.cycle + 2)
        resets = [inv.accept_edge for inv in self.model.invalidations if inv.op == "RESET"]
        for read in self.model.reads:
            start = read.present_cycle if read.present_cycle is not None else read.ar_edge
            # A read that a reset dropped is held until the reset
            end = read.r_edge
            if end is None:
                end = min((edge for edge in resets if edge > read.ar_edge), default=self.cycle)
            for cycle in range(max(start, 0), min(end, self.cycle) + 1):
                held[cycle] += 1
        return held

    def traffic_counts(self, counters: Optional[dict[str, int]] = None) -> dict[str, int]:
        """What the traffic reached, counted from the ports and the model's
        judgement of every response."""
        model = self.model
        params = self.params
        answered = [t for t in self.history if t.taken_cycle is not None and t.lookup is not None]
        counts: dict[str, int] = {"answered": len(answered), "discarded": sum(1 for t in self.history if t.discarded)}
        for status in Status:
            counts[status.name.lower()] = sum(1 for t in answered if t.status == status)

        # Misses are the lookups that a beat of their pair answered. Each is
        # put on the first beat of its pair after its acceptance, and a beat
        # that answers several of them merged the others.
        by_read: dict[int, list[Ticket]] = {}
        missed: dict[int, Read] = {}
        for ticket in answered:
            if ticket.lookup.from_read is None or ticket.status not in (Status.OK, Status.NOT_MAPPED, Status.BUS_ERROR):
                continue
            beats = [
                read
                for address in model.legal_addresses(ticket.lookup)
                for read in model.reads_by_address.get(address, [])
                if read.r_edge is not None and ticket.accept_cycle < read.r_edge < ticket.shown_cycle
            ]
            if not beats:
                continue
            first = min(beats, key=lambda read: read.r_edge)
            by_read.setdefault(first.serial, []).append(ticket)
            missed[id(ticket)] = first
        counts["reads"] = len(model.reads)
        counts["missed"] = len(missed)
        counts["merged"] = sum(len(group) - 1 for group in by_read.values())

        # A lookup answered from a read presented after its acceptance, while
        # every MSHR held a read from its acceptance through its resolve, can
        # only have waited unissued
        held = self.mshrs_held()
        full = [count >= params.num_mshr for count in held]
        unissued = 0
        for ticket in answered:
            read = missed.get(id(ticket))
            if read is None or read.present_cycle is None or read.present_cycle <= ticket.accept_cycle:
                continue
            window = range(ticket.accept_cycle, min(ticket.accept_cycle + RESOLVE_AFTER_ACCEPT, self.cycle) + 1)
            if all(full[cycle] for cycle in window):
                unissued += 1
        counts["unissued"] = unissued
        counts["all_mshr_cycles"] = sum(full)
        counts["most_held"] = max(held) if held else 0

        # Invalidations accepted while a read of a pair they cover was
        # outstanding, and the lookups that such a read answered
        invalidations = sorted((inv for inv in model.invalidations if inv.op != "RESET"), key=lambda inv: inv.accept_edge)
        edges = [inv.accept_edge for inv in invalidations]
        raced: set[int] = set()
        for read in model.reads:
            if read.r_edge is None:
                continue
            during = invalidations[bisect.bisect_left(edges, read.ar_edge) : bisect.bisect_right(edges, read.r_edge)]
            if any(inv.covers(seq, 2 * pair) for inv in during for seq, pair in read.keys):
                raced.add(read.serial)
        counts["raced_reads"] = len(raced)
        counts["raced_answers"] = sum(len(by_read.get(serial, [])) for serial in raced)
        for op in ("PAIR", "SEQ", "ALL", "WRITE"):
            counts[f"inv_{op.lower()}"] = sum(1 for inv in invalidations if inv.op == op)
        counts["resets"] = self.resets

        # Error beats by kind
        for kind in (ErrKind.SLVERR, ErrKind.DECERR, ErrKind.EXOKAY, ErrKind.NO_LAST, ErrKind.BAD_ID):
            counts[f"beat_{kind.name.lower()}"] = self.axi.beats_of(kind)

        if counters is not None:
            for name in ("hit", "miss", "merge", "bus_error"):
                counts[f"cnt_{name}"] = counters[name]
        return counts

    def report_traffic(self, counters: Optional[dict[str, int]] = None) -> dict[str, int]:
        counts = self.traffic_counts(counters)
        text = " ".join(f"{name}={value}" for name, value in counts.items())
        self.dut._log.info("traffic of %s, seed %d: %s", self.test_name, self.seed, text)
        path = os.environ.get(COUNTS_VARIABLE)
        if path:
            with open(path, "a", encoding="ascii") as output:
                output.write(f"{self.test_name}\t{self.build.name}\t{self.seed}\t{self.cycle}\t{text}\n")
        return counts


def soak_seeds() -> Optional[list[int]]:
    """The seeds of TKV_XLATE_SEEDS (first:count, or one seed), or None."""
    text = os.environ.get(SEEDS_VARIABLE, "").strip()
    if not text:
        return None
    first, _, count = text.partition(":")
    try:
        seeds = list(range(int(first, 0), int(first, 0) + (int(count) if count else 1)))
    except ValueError as error:
        raise ValueError(f"{SEEDS_VARIABLE}={text!r} is not first:count") from error
    if not seeds:
        raise ValueError(f"{SEEDS_VARIABLE}={text!r} names no seed")
    return seeds


def soak_length() -> int:
    """Factor on the lookups of the seeded random tests, 1 unless TKV_XLATE_LENGTH is set."""
    text = os.environ.get(LENGTH_VARIABLE, "").strip()
    factor = int(text) if text else 1
    if factor < 1:
        raise ValueError(f"{LENGTH_VARIABLE}={text!r} must be a whole number of at least 1")
    return factor


def with_seed(error: BaseException, seed: int) -> BaseException:
    message = f"seed {seed}: {error}"
    try:
        return type(error)(message)
    except TypeError:
        return TestbenchError(message)


def xlate_test(seed: Optional[int] = None, **options):
    """cocotb test that files its figures under its own name. A test given a
    seed takes it as its second argument, and under TKV_XLATE_SEEDS it runs
    once per soak seed instead, with the seed in its name and in the message
    of every failure."""

    def wrap(function):
        name = function.__name__
        if seed is None:

            @functools.wraps(function)
            async def run(dut):
                XlateEnv.test_name = name
                await function(dut)

            return cocotb.test(**options)(run)

        seeds = soak_seeds()
        if seeds is None:

            @functools.wraps(function)
            async def fixed(dut):
                XlateEnv.test_name = name
                await function(dut, seed)

            return cocotb.test(**options)(fixed)

        async def soaked(dut, seed):
            XlateEnv.test_name = f"{name} seed {seed}"
            try:
                await function(dut, seed)
            except Exception as error:
                raise with_seed(error, seed) from error

        soaked.__name__ = soaked.__qualname__ = name
        soaked.__doc__ = function.__doc__
        soaked.__module__ = function.__module__
        return cocotb.test(**options)(cocotb.parametrize(seed=seeds)(soaked))

    return wrap


# Random traffic


@dataclass
class TrafficMix:
    lookups: int = 1000
    ports: Optional[list[int]] = None
    sequences: tuple[int, ...] = (1, 2, 3)
    # Blocks drawn from the first ones of each table, so pairs repeat and hit
    blocks: int = 48
    gap: tuple[int, int] = (0, 3)
    remap_rate: float = 0.02
    append_rate: float = 0.02
    pair_inv_rate: float = 0.01
    seq_inv_rate: float = 0.005
    all_inv_rate: float = 0.002
    out_of_range_rate: float = 0.02
    off_sequence_rate: float = 0.01
    ready: tuple[float, float] = (0.3, 1.0)


async def random_traffic(env: XlateEnv, mix: TrafficMix, rng: random.Random, disabled: tuple[int, ...] = ()) -> list[Ticket]:
    """Lookups on every port with remaps followed by their PAIR
    invalidation, appends without one, and SEQ and ALL invalidations, with
    random back-pressure on every response channel."""
    params = env.params
    ports = mix.ports if mix.ports is not None else list(range(params.num_ports))
    for port in ports:
        env.set_ready(port, rng.uniform(*mix.ready))
    tickets = []
    sent = 0
    while sent < mix.lookups:
        await env.cycles(1)
        for port in ports:
            if len(env.drivers[port].queue) < 2:
                roll = rng.random()
                if roll < mix.off_sequence_rate and disabled:
                    seq = rng.choice(disabled)
                    block = rng.randrange(mix.blocks)
                else:
                    seq = rng.choice(mix.sequences)
                    limit = mix.blocks + (4 if roll < mix.off_sequence_rate + mix.out_of_range_rate else 0)
                    block = rng.randrange(limit)
                tickets.append(env.lookup(port, seq, block, rng.randint(*mix.gap)))
                sent += 1

        # Software changes a mapped entry only with an invalidation after it,
        # and sends none while it drives the command registers
        if env.commands_active:
            continue
        roll = rng.random()
        seq = rng.choice(mix.sequences)
        block = rng.randrange(mix.blocks)
        base = env.base_of(seq)
        mapped = env.memory.read_word(base + 4 * block) >> 31
        if roll < mix.remap_rate and mapped and not env.inv.queue:
            env.map(seq, block, rng.getrandbits(PAGE_W))
            env.invalidate(InvKind.PAIR, seq, block ^ rng.randrange(2))
        elif roll < mix.remap_rate + mix.append_rate and not mapped:
            env.map(seq, block, rng.getrandbits(PAGE_W))
        elif roll < mix.remap_rate + mix.append_rate + mix.pair_inv_rate and not env.inv.queue:
            env.invalidate(InvKind.PAIR, seq, block)
        elif roll < mix.remap_rate + mix.append_rate + mix.pair_inv_rate + mix.seq_inv_rate and not env.inv.queue:
            env.invalidate(InvKind.SEQ, seq)
        elif roll < mix.remap_rate + mix.append_rate + mix.pair_inv_rate + mix.seq_inv_rate + mix.all_inv_rate and not env.inv.queue:
            env.invalidate(rng.choice((InvKind.ALL, InvKind.RSVD)))
    return tickets


def fill_tables(env: XlateEnv, sequences: tuple[int, ...], blocks: int, rng: random.Random, mapped_share: float = 0.9) -> None:
    for seq in sequences:
        for block in range(blocks):
            if rng.random() < mapped_share:
                env.map(seq, block, rng.getrandbits(PAGE_W))
            else:
                env.unmap(seq, block)
