"""Register block at the top level, checked through APB against the register model."""

from __future__ import annotations

import logging
import os
import random
from collections import Counter
from typing import Callable, Optional

import cocotb
from cocotb.triggers import RisingEdge

import tkv_cover
from tkv_apb import RegisterPort, Transfer
from tkv_env import (
    ADDR_FREE,
    ADDR_ID,
    ADDR_PARAMS,
    ADDR_STATUS,
    ADDR_WMARK_STATUS,
    BATCH_MAX,
    ID_VALUE,
    RESET_SETTLE_CYCLES,
    Env,
    Request,
    TestbenchError,
    Ticket,
    init_walk,
    tkv_test,
)
from tkv_helpers import copy_request, lane, mid_cycle, prepare, present_at, quiet_engine, timeline
from tkv_model import BuddyModel, Op, Status
from tkv_reg_model import (
    AVAIL,
    CTRL,
    CTRL_REINIT,
    DROPPED_MAX,
    ERR_DROPPED,
    ERR_INFO,
    ERR_LEVEL,
    ERR_PAGE,
    ERR_POP,
    FREE,
    IRQ_ALL,
    IRQ_DROPPED,
    IRQ_ENABLE,
    IRQ_ERROR,
    IRQ_INIT_DONE,
    IRQ_LOW_WATER,
    IRQ_STATUS,
    LOG_DEPTH,
    RSV_BASE,
    RSV_COUNT,
    STATUS,
    STATUS_IDLE,
    STATUS_INIT_BUSY,
    WMARK,
    WMARK_STATUS,
    Access,
    RegisterModel,
    decode_info,
    error_record,
    merge_bytes,
    precedes,
)
from tkv_targets import ALLOC_BOUND, free_bound
from tkv_traffic import RandomTraffic, drain_pool, order_weights


@tkv_test()
async def test_registers(dut):
    env = await Env.create(dut, seed=11, budget=20_000, name="registers")
    build = env.build

    status = await env.apb.read(ADDR_STATUS)
    assert status & STATUS_INIT_BUSY == 0, f"STATUS reads 0x{status:x} after initialization"
    assert status & STATUS_IDLE, f"STATUS reads 0x{status:x} with no request in the engine"

    # Addresses outside the table
    holes = [0x01C, 0x034, 0x0FC, 0x200, 0xFFC] + [ADDR_FREE + 4 * m for m in range(build.max_order, 16)]
    for address in holes:
        assert await env.apb.read_error(address), f"read of unmapped address 0x{address:03x} did not return PSLVERR"

    # Every write is refused and changes nothing
    for address in [ADDR_ID, ADDR_PARAMS, ADDR_STATUS, ADDR_WMARK_STATUS, ADDR_FREE, ADDR_FREE + 4 * (build.max_order - 1)]:
        assert await env.apb.write_error(address, 0xFFFF_FFFF), f"write to 0x{address:03x} did not return PSLVERR"
    assert await env.apb.read(ADDR_ID) == ID_VALUE
    await env.check_params()
    await env.check_free_counts()

    # Counts follow traffic
    for order in range(build.max_order):
        env.send(Request(Op.ALLOC, order=order), order % env.streams)
    await env.check_free_counts()
    await env.free_all()
    await env.finish()


# AVAIL_m may trail the free counts by up to 8 cycles, and a read may show
# the state of the cycle before its access phase.
AVAIL_SETTLE = 9

# TKV_REG_SEED moves every seed of this file, to rerun the tests on other traffic
SEED_OFFSET = int(os.environ.get("TKV_REG_SEED", "0"))

# Known issues of the RTL. These tests fail on it for the reason given, so a
# full run skips them, and a COCOTB_TEST_FILTER that names them still runs
# them. The rebuild test must be skipped rather than run and waived, because
# an RTL assertion ends the whole simulation of the build.
KNOWN_ISSUES: dict[str, str] = {}


def known_issue(name: str) -> bool:
    if name in KNOWN_ISSUES:
        logging.getLogger("cocotb.tkv_regs").warning("KNOWN ISSUE, skipped in a full run: %s, %s", name, KNOWN_ISSUES[name])
        return True
    return False


class Bench:
    """Environment, register port and register model of one test."""

    def __init__(self, env: Env, seed: int):
        self.env = env
        build = env.build
        self.port = RegisterPort(env, seed)
        self.regs = RegisterModel(build.num_pages, build.max_order, build.num_streams, build.num_rsv, build.rsp_slots, build.reserved)
        self.rng = random.Random(seed + 1)
        self.history_start = len(env.scoreboard.history)
        self.reinit_cycle: Optional[int] = None
        self.reinit_durations: list[int] = []
        self.last_reinit = (0, 0)
        self.reinit_accepts: list[Ticket] = []

    @classmethod
    async def create(cls, dut, seed: int, budget: int, name: str) -> "Bench":
        seed += SEED_OFFSET
        env = await Env.create(dut, seed=seed, budget=budget, name=name)
        return cls(env, seed)

    @property
    def model(self) -> BuddyModel:
        return self.env.model

    @property
    def build(self):
        return self.env.build

    def fail(self, message: str) -> None:
        self.env.fail(message)

    async def finish(self) -> None:
        """Compare every register with the model and end the test."""
        await self.check_all(" at the end")
        await self.env.finish()

    # Register access with the model

    async def write(self, address: int, data: int, strobe: int = 0xF, at: Optional[int] = None) -> tuple[Transfer, dict]:
        transfer = await self.port.write(address, data, strobe, at)
        effects = self.regs.write(address, data, strobe, self.model)
        return transfer, effects

    async def clear_thresholds(self) -> None:
        for m in range(self.build.max_order):
            await self.write(WMARK + 4 * m, 0)

    async def expect_read(self, address: int, expected: int, what: str = "") -> int:
        value = await self.port.read(address)
        if value != expected:
            self.fail(f"{self.regs.name(address)} reads 0x{value:x}, expected 0x{expected:x}{what}")
        return value

    async def check_irq(self, what: str = "") -> int:
        value = await self.port.read(IRQ_STATUS)
        problem = self.regs.irq_check(value)
        if problem:
            self.fail(problem + what)
        return value

    async def check_all(self, what: str = "") -> None:
        """Read every register and compare it with the model at rest."""
        regs = self.regs
        addresses = [register.address for register in regs.registers]
        values = await self.port.read_many(addresses)
        problems = []
        for address, value in zip(addresses, values):
            if address == IRQ_STATUS:
                problem = regs.irq_check(value)
                if problem:
                    problems.append(problem)
                continue
            expected = regs.expected(address, self.model)
            if expected is not None and value != expected:
                problems.append(f"{regs.name(address)} reads 0x{value:x}, expected 0x{expected:x}")
        if problems:
            self.fail(f"register check{what} at cycle {self.env.cycle}: " + "; ".join(problems))

    # Quiescence

    def collect_errors(self) -> tuple[int, int]:
        """Hand the error records of every request answered since the last
        call to the log model."""
        history = self.env.scoreboard.history
        tickets = history[self.history_start :]
        waiting = [t for t in tickets if not t.done]
        if waiting:
            raise TestbenchError(f"{len(waiting)} requests are still unanswered when the error log is checked")
        self.history_start = len(history)
        records = [record for record in map(error_record, tickets) if record is not None]
        return self.regs.errors_found(records)

    async def quiesce(self) -> None:
        await self.env.settle()
        await self.env.wait_idle()
        await self.env.cycles(AVAIL_SETTLE)
        # Any traffic since the last look may have taken AVAIL below a threshold for a while
        if len(self.env.scoreboard.history) > self.history_start and any(self.regs.wmark):
            self.regs.irq_may |= IRQ_LOW_WATER
        self.collect_errors()
        self.regs.note_low_water(self.model)

    def after_reset(self) -> None:
        self.regs.reset()
        self.history_start = len(self.env.scoreboard.history)

    def apply_around(self, distance: int, apply: Callable[[], None]) -> None:
        """Bring the model through a register write and the errors found around
        it in the order the block takes them. A write in the event cycle or
        before it comes first."""
        if distance <= 0:
            apply()
            self.collect_errors()
        else:
            self.collect_errors()
            apply()

    # Error log

    async def pop_all(self) -> int:
        """Read and remove every record, checking each against the model."""
        log = self.regs.log
        level = await self.port.read(ERR_LEVEL)
        if level != log.level:
            self.fail(f"ERR_LEVEL reads {level}, the model has {log.level} records")
        for index in range(level):
            info, page = await self.port.read_many([ERR_INFO, ERR_PAGE])
            problem = log.pop(info, page)
            if problem:
                self.fail(f"record {index} of {level}: {problem}")
            # Only bit 0 of the write pops, so the other bits are random
            await self.write(ERR_POP, self.rng.getrandbits(32) | 1)
            await self.expect_read(ERR_LEVEL, level - index - 1, " after a pop")
        info, page = await self.port.read_many([ERR_INFO, ERR_PAGE])
        problem = log.pop(info, page)
        if problem:
            self.fail(problem)
        return level

    # Reinitialization

    def guard_acceptance(self) -> None:
        """Note every acceptance after the REINIT write until the end of the
        rebuild is seen, to be judged against the last cycle seen busy."""
        scoreboard = self.env.scoreboard
        original = type(scoreboard).on_accept.__get__(scoreboard)

        def guarded(cycle: int, ticket: Ticket) -> None:
            if self.reinit_cycle is not None and cycle > self.reinit_cycle:
                self.reinit_accepts.append(ticket)
            original(cycle, ticket)

        scoreboard.on_accept = guarded

    async def reinit(
        self, second_write_at: Optional[float] = None, zero_write_at: Optional[float] = None, expected_cycles: int = 0, at: Optional[int] = None
    ) -> int:
        """Write CTRL.REINIT, in the access cycle at when given, follow the
        rebuild and return its length in cycles. The optional writes are
        placed at that share of expected_cycles after the REINIT write."""
        env = self.env
        port = self.port
        env.budget += env.init_budget()
        self.guard_acceptance()
        await self.write(IRQ_STATUS, IRQ_INIT_DONE)
        # Availability passes through zero during the rebuild
        if any(self.regs.wmark):
            self.regs.irq_may |= IRQ_LOW_WATER

        # The scoreboard worked out every accepted response at acceptance, so
        # the model can move to the new pool as soon as the write is done.
        transfer, effects = await self.write(CTRL, CTRL_REINIT, at=at)
        if not effects.get("reinit"):
            raise TestbenchError("the REINIT write was not modelled as one")
        write_cycle = transfer.cycle
        self.reinit_cycle = write_cycle
        env.note_reinit(write_cycle)
        env.dut._log.info("CTRL.REINIT written in cycle %d", write_cycle)
        env.scoreboard.model = self.regs.build_model()

        first = True
        last_busy = write_cycle
        extra = []
        if second_write_at is not None:
            extra.append((write_cycle + int(second_write_at * expected_cycles), CTRL_REINIT))
        if zero_write_at is not None:
            extra.append((write_cycle + int(zero_write_at * expected_cycles), 0))
        extra.sort()
        while True:
            if extra and env.cycle >= extra[0][0]:
                _, data = extra.pop(0)
                await port.write(CTRL, data)
            irq, ctrl, status = await port.run([Transfer(IRQ_STATUS), Transfer(CTRL), Transfer(STATUS)])
            busy = status.value & STATUS_INIT_BUSY
            if any(t.error for t in (irq, ctrl, status)):
                self.fail(f"register read returned PSLVERR during reinitialization at cycle {status.cycle}")
            if first and not (busy and ctrl.value & CTRL_REINIT):
                self.fail(
                    f"CTRL reads 0x{ctrl.value:x} and STATUS 0x{status.value:x} at cycles {ctrl.cycle} and {status.cycle}, "
                    f"right after the REINIT write of cycle {write_cycle}"
                )
            first = False
            if busy and not ctrl.value & CTRL_REINIT:
                self.fail(f"CTRL.REINIT read 0 at cycle {ctrl.cycle} and STATUS.INIT_BUSY 1 after it at cycle {status.cycle}")
            if busy and irq.value & IRQ_INIT_DONE:
                self.fail(f"IRQ_STATUS.INIT_DONE read 1 at cycle {irq.cycle} and STATUS.INIT_BUSY 1 after it at cycle {status.cycle}")
            if not busy:
                break
            last_busy = status.cycle
            # Requests held at the port through a long rebuild are not hung, and the budget check above bounds the wait
            env.last_progress = env.cycle
            if status.cycle - write_cycle > env.init_budget():
                self.fail(f"STATUS.INIT_BUSY still reads 1 {status.cycle - write_cycle} cycles after the REINIT write")
        done_cycle = status.cycle
        self.reinit_cycle = None
        self.regs.init_done()
        self.last_reinit = (write_cycle, done_cycle)
        await self.expect_read(CTRL, 0, " after the pool was built")

        # No stream may be ready or accepted from the cycle after the write
        # until the last cycle that a STATUS read showed busy, its setup cycle
        for ticket in self.reinit_accepts:
            if ticket.accept_cycle < last_busy:
                self.fail(
                    f"stream {ticket.stream} {ticket.request.describe()} was accepted at cycle {ticket.accept_cycle}, after "
                    f"the REINIT write of cycle {write_cycle}, while STATUS.INIT_BUSY read 1 for cycle {last_busy - 1}"
                )
        self.reinit_accepts = []
        for cycle in range(write_cycle + 1, last_busy):
            ready = port.req_ready.get(cycle)
            if ready is None:
                self.fail(f"o_req_ready was not sampled in cycle {cycle}")
            if ready:
                self.fail(f"o_req_ready 0x{ready:x} in cycle {cycle}, after the REINIT write of cycle {write_cycle}")
        duration = done_cycle - write_cycle
        self.reinit_durations.append(duration)
        blocks = len(self.model.initial_blocks)
        env.dut._log.info(
            "reinitialization of %d blocks took %d cycles from the write to the first STATUS read with INIT_BUSY 0",
            blocks,
            duration,
        )
        return duration


def spread_around(values: list[int]) -> bool:
    """Whether the distances of a set of races fall before, on and after zero."""
    return min(values) < 0 and 0 in values and max(values) > 0


async def pop_record(port: RegisterPort) -> tuple[int, int]:
    """Read and pop the oldest record, without the model."""
    info, page = await port.read_many([ERR_INFO, ERR_PAGE])
    await port.write(ERR_POP, 1)
    return info, page


async def write_ranges(bench: Bench, ranges: list[tuple[int, int]]) -> None:
    for i, (base, count) in enumerate(ranges):
        await bench.write(RSV_BASE + 4 * i, base)
        await bench.write(RSV_COUNT + 4 * i, count)


def decode_error(build, rng: random.Random) -> Request:
    choice = rng.randrange(4)
    page = rng.getrandbits(32)
    if choice == 0:
        return Request(3, order=rng.randrange(16), count=rng.randrange(32), page=page)
    if choice == 1:
        return Request(rng.choice([Op.ALLOC, Op.BATCH, Op.FREE]), order=rng.randrange(build.max_order, 16), count=1, page=page)
    if choice == 2:
        return Request(Op.BATCH, order=rng.randrange(build.max_order), count=rng.choice([0, 17, 31]), page=page)
    return Request(Op.FREE, order=rng.randrange(build.max_order), page=rng.randrange(build.num_pages, 1 << 32))


def check_error(bench: Bench, rng: random.Random) -> Request:
    """FREE of a block that is free at the moment, found in the engine."""
    model = bench.model
    orders = [m for m in range(bench.build.max_order) if model.free_count(m)]
    order = rng.choice(orders)
    page = rng.choice(model.free_blocks(order)[:32])
    return Request(Op.FREE, order=order, page=page)


# Reset values


@cocotb.test()
async def test_reg_reset_values(dut):
    bench = await Bench.create(dut, seed=301, budget=4_000, name="register reset values")
    env, port, regs = bench.env, bench.port, bench.regs

    await bench.expect_read(IRQ_STATUS, IRQ_INIT_DONE, " after reset")
    await bench.expect_read(STATUS, STATUS_IDLE, " after initialization")
    await bench.check_all(" after reset")
    if any(port.irq.values()):
        env.fail("o_irq was high with IRQ_ENABLE at its reset value of 0")
    await env.finish()


@cocotb.test()
async def test_reg_reset_restores(dut):
    bench = await Bench.create(dut, seed=302, budget=20_000, name="register reset restores")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build

    # Move every register away from its reset value
    await bench.write(IRQ_ENABLE, IRQ_ALL)
    for m in range(build.max_order):
        await bench.write(WMARK + 4 * m, rng.randrange(1, regs.wmark_mask + 1))
    for i in range(build.num_rsv):
        await bench.write(RSV_BASE + 4 * i, rng.getrandbits(32))
        await bench.write(RSV_COUNT + 4 * i, rng.getrandbits(32))
    for _ in range(LOG_DEPTH + 3):
        env.send(decode_error(build, rng), rng.randrange(env.streams))
    env.send(Request(Op.ALLOC, order=0))
    await bench.quiesce()
    await bench.check_all(" before the reset")
    if regs.log.dropped != 3:
        raise TestbenchError(f"the model dropped {regs.log.dropped} records, the test meant 3")

    watch = cocotb.start_soon(watch_init(bench))
    await env.reset()
    bench.after_reset()
    reset_cycle, polls = await watch
    await bench.expect_read(IRQ_STATUS, IRQ_INIT_DONE, " after the second reset")
    await bench.check_all(" after the second reset")

    # The reset reaches the register block two cycles after the first low
    # edge, so o_irq may still be high in the first three reset cycles
    await env.cycles(2)
    high = [cycle for cycle in range(reset_cycle + RESET_SETTLE_CYCLES, env.cycle) if port.irq.get(cycle)]
    if high:
        env.fail(f"o_irq high in cycles {high[:4]} from the fourth cycle of reset on, with IRQ_ENABLE reset to 0")
    dut._log.info("%d polls during initialization saw INIT_BUSY 1 and INIT_DONE 0", polls)

    # A reset in the middle of traffic with errors leaves no record behind
    for m in range(build.max_order):
        await bench.write(WMARK + 4 * m, rng.randrange(regs.wmark_mask + 1))
    await bench.write(IRQ_ENABLE, IRQ_ALL)
    traffic = RandomTraffic(env, 10 * env.build.random_ops, seed=3021 + SEED_OFFSET, error_rate=0.3)
    traffic.start()
    await env.cycles(300)
    level = await port.read(ERR_LEVEL)
    await env.reset()
    traffic.stop()
    bench.after_reset()
    await bench.expect_read(IRQ_STATUS, IRQ_INIT_DONE, " after a reset under traffic")
    await bench.check_all(" after a reset under traffic")
    dut._log.info("reset under traffic with %d records in the log", level)
    if not level:
        env.fail("the log was empty when the reset came, so clearing it on reset was not checked")
    await env.finish()


async def watch_init(bench: Bench) -> tuple[int, int]:
    """Follow a reset: return its first cycle and the number of polls that
    saw the pool still being built, with INIT_DONE and CTRL.REINIT clear in
    each of them."""
    env, port = bench.env, bench.port
    while not env.in_reset:
        await RisingEdge(env.dut.i_clk)
    reset_cycle = env.cycle
    while env.in_reset:
        await RisingEdge(env.dut.i_clk)
    polls = 0
    while True:
        irq, ctrl, status = await port.run([Transfer(IRQ_STATUS), Transfer(CTRL), Transfer(STATUS)])
        if irq.error or ctrl.error or status.error:
            bench.fail(f"register read returned PSLVERR during initialization at cycle {status.cycle}")
        busy = status.value & STATUS_INIT_BUSY
        if busy and irq.value & IRQ_INIT_DONE:
            bench.fail(f"IRQ_STATUS.INIT_DONE read 1 at cycle {irq.cycle} and STATUS.INIT_BUSY 1 after it at cycle {status.cycle}")
        # No REINIT was written, so the build after the reset never shows in CTRL
        if ctrl.value & CTRL_REINIT:
            bench.fail(f"CTRL.REINIT read 1 at cycle {ctrl.cycle} in the build after a reset")
        if not busy:
            break
        polls += 1
        await env.cycles(bench.rng.randrange(1, 40))
    if polls == 0:
        bench.fail("no poll saw STATUS.INIT_BUSY 1 after the reset")
    return reset_cycle, polls


# Read, write and byte strobes


@cocotb.test()
async def test_reg_read_write(dut):
    bench = await Bench.create(dut, seed=303, budget=30_000, name="register read and write")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng

    # Plain storage registers, whole words and then every strobe pattern
    storage = [r for r in regs.registers if r.access == Access.RW and r.address not in (CTRL, ERR_DROPPED, ERR_POP)]
    patterns = [0xFFFF_FFFF, 0, 0xA5A5_A5A5, 0x5A5A_5A5A]
    for register in storage:
        for data in patterns + [rng.getrandbits(32)]:
            await bench.write(register.address, data)
            await bench.expect_read(register.address, regs.expected(register.address, bench.model), f" after writing 0x{data:08x}")
        for strobe in range(16):
            data = rng.getrandbits(32)
            before = regs.expected(register.address, bench.model)
            await bench.write(register.address, data, strobe)
            expected = merge_bytes(before, data, strobe) & register.mask
            if regs.expected(register.address, bench.model) != expected:
                raise TestbenchError(f"model of {register.name} disagrees with the strobe rule")
            await bench.expect_read(register.address, expected, f" after writing 0x{data:08x} with strobes 0x{strobe:x}")
    await bench.check_all(" after the storage registers")

    # Thresholds back to 0, so the interrupt bits below are not disturbed
    await bench.clear_thresholds()
    await bench.write(IRQ_STATUS, IRQ_ALL)
    await bench.check_irq(" after clearing every bit")

    # IRQ_STATUS is write-one-to-clear, byte 0 only
    await env.reset()
    bench.after_reset()
    await bench.expect_read(IRQ_STATUS, IRQ_INIT_DONE)
    await bench.write(IRQ_STATUS, 0)
    await bench.write(IRQ_STATUS, IRQ_INIT_DONE, strobe=0xE)
    await bench.write(IRQ_STATUS, 0xFFFF_FFFF & ~IRQ_INIT_DONE)
    await bench.expect_read(IRQ_STATUS, IRQ_INIT_DONE, " after writes that do not clear INIT_DONE")
    await bench.write(IRQ_STATUS, IRQ_INIT_DONE, strobe=0x1)
    await bench.expect_read(IRQ_STATUS, 0, " after INIT_DONE was cleared")

    # CTRL writes that must not start a reinitialization
    for data, strobe in [(0, 0xF), (0xFFFF_FFFE, 0xF), (0xFFFF_FFFF, 0xE), (CTRL_REINIT, 0x0)]:
        await bench.write(CTRL, data, strobe)
        await bench.expect_read(CTRL, 0, f" after writing 0x{data:08x} with strobes 0x{strobe:x}")
        await bench.expect_read(STATUS, STATUS_IDLE, f" after writing CTRL 0x{data:08x} with strobes 0x{strobe:x}")
    await env.cycles(8)
    await bench.expect_read(IRQ_STATUS, 0, " after CTRL writes that start nothing")

    # ERR_POP reads zero and pops only on bit 0 of byte 0
    for _ in range(2):
        await env.do(Request(3, order=1, page=bench.rng.getrandbits(32)))
    await bench.quiesce()
    for data, strobe in [(0xFFFF_FFFE, 0xF), (1, 0xE), (1, 0x0), (0, 0xF)]:
        await bench.write(ERR_POP, data, strobe)
        await bench.expect_read(ERR_POP, 0)
        await bench.expect_read(ERR_LEVEL, 2, f" after an ERR_POP write of 0x{data:08x} with strobes 0x{strobe:x}")
    await bench.check_all(" with two records")
    await bench.pop_all()
    await bench.write(ERR_POP, 1)
    await bench.expect_read(ERR_LEVEL, 0, " after a pop of an empty log")
    await bench.finish()


# PSLVERR


@cocotb.test()
async def test_reg_slverr(dut):
    bench = await Bench.create(dut, seed=304, budget=40_000, name="register errors")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build

    # State that a stray write would show: records, thresholds, an enable
    await env.do(Request(3, order=2, page=0x1234_5678))
    await env.do(Request(Op.FREE, order=0, page=build.num_pages))
    for m in range(build.max_order):
        await bench.write(WMARK + 4 * m, 1 + m)
    await bench.write(IRQ_ENABLE, IRQ_ERROR)
    await bench.quiesce()
    await bench.check_all(" before the error accesses")

    transfers: list[Transfer] = []
    for address in regs.unmapped_addresses():
        transfers.append(Transfer(address))
        transfers.append(Transfer(address, write=True, data=0xFFFF_FFFF, strobe=rng.choice([0xF, 0x1, 0x8])))
    for register in regs.registers:
        for offset in (1, 2, 3):
            transfers.append(Transfer(register.address + offset))
            transfers.append(Transfer(register.address + offset, write=True, data=0xFFFF_FFFF))
        if register.access == Access.RO:
            transfers.append(Transfer(register.address, write=True, data=0xFFFF_FFFF))
            transfers.append(Transfer(register.address, write=True, data=0, strobe=rng.randrange(1, 16)))
    for start in range(0, len(transfers), 64):
        await port.run(transfers[start : start + 64])
    missed = [t for t in transfers if not t.error]
    if missed:
        listing = ", ".join(f"{'write' if t.write else 'read'} 0x{t.address:03x}" for t in missed[:12])
        env.fail(f"{len(missed)} of {len(transfers)} accesses that must fail returned no PSLVERR: {listing}")
    dut._log.info("%d accesses returned PSLVERR as required", len(transfers))

    # Nothing changed, including no pop, clear or reinitialization
    await env.cycles(8)
    await bench.check_all(" after the error accesses")
    await bench.pop_all()
    await env.finish()


# Free counts, availability and thresholds under traffic


async def sample_under_traffic(bench: Bench, stop: list) -> int:
    """Read counts while traffic runs. They move, so only their bounds are checked."""
    build = bench.build
    reads = 0
    while not stop:
        m = bench.rng.randrange(build.max_order)
        status, free, avail, level, wmark = await bench.port.read_many([STATUS, FREE + 4 * m, AVAIL + 4 * m, ERR_LEVEL, WMARK_STATUS])
        reads += 5
        if status & STATUS_INIT_BUSY:
            bench.fail(f"STATUS reads 0x{status:x} during traffic")
        if avail > build.num_pages >> m or free > build.num_pages >> m:
            bench.fail(f"FREE_{m} {free} or AVAIL_{m} {avail} exceeds the {build.num_pages >> m} order-{m} blocks of the pool")
        if level > LOG_DEPTH:
            bench.fail(f"ERR_LEVEL reads {level}")
        if wmark >> build.max_order:
            bench.fail(f"WMARK_STATUS reads 0x{wmark:x}, with bits at or above MAX_ORDER")
        await bench.env.cycles(bench.rng.randrange(1, 20))
    return reads


@cocotb.test()
async def test_reg_counts_after_traffic(dut):
    bench = await Bench.create(dut, seed=305, budget=120_000, name="register counts after traffic")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build
    rounds = 4
    traffic = RandomTraffic(env, 0, seed=3051 + SEED_OFFSET)
    env.set_gaps(0, 3)
    env.set_backpressure([rng.choice([1.0, 0.7, 0.4]) for _ in range(env.streams)])

    for index in range(rounds):
        # Thresholds around the current availability
        for m in range(build.max_order):
            capacity = regs.avail(bench.model, m)
            value = rng.choice([0, capacity // 2, capacity, capacity + 1, rng.randrange(regs.wmark_mask + 1)])
            await bench.write(WMARK + 4 * m, value)
        # AVAIL can dip below a threshold for a moment while traffic runs
        if any(regs.wmark):
            regs.irq_may |= IRQ_LOW_WATER

        stop: list = []
        sampler = cocotb.start_soon(sample_under_traffic(bench, stop))
        traffic.ops += build.random_ops // rounds
        traffic.start()
        await env.settle()
        stop.append(True)
        await sampler

        await bench.quiesce()
        await env.check_free_counts()
        await bench.check_all(f" after traffic round {index}")
        dut._log.info(
            "round %d: %d requests, log level %d, %d dropped, AVAIL %s",
            index,
            env.scoreboard.applied,
            regs.log.level,
            regs.log.dropped,
            [regs.avail(bench.model, m) for m in range(build.max_order)],
        )
        await bench.pop_all()
        await bench.write(ERR_DROPPED, 0)
        await bench.write(IRQ_STATUS, IRQ_ALL)
        await bench.check_all(f" after clearing round {index}")
    traffic.stop()

    await bench.clear_thresholds()
    await env.free_all()
    await bench.quiesce()
    await bench.check_all(" after every block was freed")
    await env.finish()


async def wait_answered(bench: Bench, ticket: Ticket) -> None:
    while not ticket.done:
        await RisingEdge(bench.env.dut.i_clk)
        bench.env.raise_error()


@cocotb.test()
async def test_reg_avail_lag(dut):
    bench = await Bench.create(dut, seed=306, budget=30_000, name="availability lag")
    env, port, regs = bench.env, bench.port, bench.regs
    build = env.build
    rng = bench.rng
    env.set_backpressure([1.0] * env.streams)

    steps = []
    for order in range(build.max_order):
        steps.append(Request(Op.ALLOC, order=order))
        steps.append(Request(Op.BATCH, order=order, count=rng.randint(2, BATCH_MAX)))
    live: list[tuple[int, int]] = []
    measured = 0
    for request in steps + [None] * (3 * build.max_order):
        if request is None:
            if not live:
                break
            page, order = live.pop(rng.randrange(len(live)))
            request = Request(Op.FREE, order=order, page=page)
        await env.settle()
        order = request.order
        before = regs.avail(bench.model, order)

        # The threshold sits so that this request flips WMARK_STATUS bit order
        threshold = before + 1 if request.op == Op.FREE else before
        await bench.write(WMARK + 4 * order, threshold)
        regs.irq_may |= IRQ_LOW_WATER

        ticket = env.send(request, rng.randrange(env.streams))
        await wait_answered(bench, ticket)
        if ticket.status != Status.OK:
            env.fail(f"{request.describe()} returned {ticket.status} in the lag test")
        if request.op != Op.FREE:
            live.extend((page, order) for page in ticket.pages)

        addresses = [AVAIL + 4 * m for m in range(build.max_order)] + [WMARK_STATUS]
        transfers = await port.run([Transfer(a) for a in addresses], at=ticket.response_cycle + AVAIL_SETTLE)
        for transfer in transfers:
            expected = regs.expected(transfer.address, bench.model)
            if transfer.value != expected:
                env.fail(
                    f"{regs.name(transfer.address)} reads 0x{transfer.value:x} at cycle {transfer.cycle}, expected 0x{expected:x}, "
                    f"{transfer.cycle - ticket.response_cycle} cycles after the response to {request.describe()}"
                )
        if not (transfers[-1].value >> order & 1) == (request.op != Op.FREE):
            env.fail(f"WMARK_STATUS 0x{transfers[-1].value:x} did not flip bit {order} for {request.describe()}")
        await bench.write(WMARK + 4 * order, 0)
        measured += 1
    dut._log.info("%d requests each checked AVAIL and WMARK_STATUS %d cycles after the response", measured, AVAIL_SETTLE)
    await bench.quiesce()
    await bench.finish()


async def threshold_grid(bench: Bench, what: str) -> int:
    """Thresholds at 0, at the availability and one either side, at the
    order's block count and above it, per order and for all orders at once."""
    env, port, regs = bench.env, bench.port, bench.regs
    build = env.build
    checks = 0
    capacities = [regs.avail(bench.model, m) for m in range(build.max_order)]

    for m in range(build.max_order):
        capacity = capacities[m]
        limit = build.num_pages >> m
        values = {0, 1, capacity, capacity + 1, 16, 17, limit, limit + 1, regs.wmark_mask}
        if capacity:
            values.add(capacity - 1)
        for value in sorted(values):
            await bench.write(WMARK + 4 * m, value)
            reporting = capacity < value
            if value == 0 and reporting or value > limit and not reporting:
                raise TestbenchError(f"the model reports {reporting} for threshold {value} of order {m}")
            avail, status = await port.read_many([AVAIL + 4 * m, WMARK_STATUS])
            if avail != capacity:
                env.fail(f"AVAIL_{m} reads {avail}, the model has {capacity}{what}")
            if status != (reporting << m):
                env.fail(f"WMARK_STATUS reads 0x{status:x} with WMARK_{m} {value} and AVAIL_{m} {capacity}, expected 0x{reporting << m:x}{what}")
            if value > 16 and capacity >= value and not status:
                tkv_cover.hit("review.R7")

            # A level that is still low sets LOW_WATER again in the cycle of the clearing write
            await bench.write(IRQ_STATUS, IRQ_LOW_WATER)
            irq = await port.read(IRQ_STATUS)
            if bool(irq & IRQ_LOW_WATER) != reporting:
                env.fail(
                    f"IRQ_STATUS.LOW_WATER reads {irq >> 2 & 1} after a clear with WMARK_{m} {value} and AVAIL_{m} {capacity}{what}"
                )
            checks += 1
        await bench.write(WMARK + 4 * m, 0)

    all_orders = (1 << build.max_order) - 1
    for offset, expected in ((0, 0), (1, all_orders)):
        for m in range(build.max_order):
            await bench.write(WMARK + 4 * m, capacities[m] + offset)
        await bench.expect_read(WMARK_STATUS, expected, f" with every threshold at AVAIL + {offset}{what}")
        checks += 1
    await bench.clear_thresholds()
    await bench.write(IRQ_STATUS, IRQ_LOW_WATER)
    await bench.check_irq(what)
    return checks


@cocotb.test()
async def test_reg_watermark_thresholds(dut):
    bench = await Bench.create(dut, seed=307, budget=40_000, name="watermark thresholds")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build

    checks = await threshold_grid(bench, " on the initial pool")

    # Shape small and zero availabilities: drain, then give a few blocks back
    await drain_pool(env)
    live = sorted(bench.model.live.items())
    for page, order in rng.sample(live, min(len(live), 5)):
        env.send(Request(Op.FREE, order=order, page=page))
    for order in range(min(3, build.max_order)):
        env.send(Request(Op.ALLOC, order=order))
    await bench.quiesce()
    checks += await threshold_grid(bench, " on a nearly empty pool")
    dut._log.info("%d threshold settings checked", checks)
    await bench.finish()


# Error log


@cocotb.test()
async def test_reg_error_log_codes(dut):
    bench = await Bench.create(dut, seed=308, budget=60_000, name="error log codes")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build
    top = build.max_order - 1
    await bench.write(IRQ_STATUS, IRQ_ALL)

    def stream() -> int:
        return rng.randrange(env.streams)

    async def group(requests: list[tuple[Request, Status]]) -> None:
        for request, status in requests:
            ticket = await env.do(request, stream())
            env.expect(ticket, status)
        await bench.quiesce()
        await bench.check_all(" with records in the log")
        await bench.pop_all()
        await bench.check_all(" after the records were read")
        await bench.write(IRQ_STATUS, IRQ_ERROR)
        await bench.check_irq(" after ERROR was cleared")

    await group(
        [
            (Request(3, order=1, count=3, page=0xDEAD_BEEF), Status.BAD_REQUEST),
            (Request(Op.ALLOC, order=build.max_order, page=0x0000_0001), Status.BAD_REQUEST),
            (Request(Op.ALLOC, order=15, page=0x8000_0000), Status.BAD_REQUEST),
            (Request(Op.BATCH, order=0, count=0, page=0x1234_5678), Status.BAD_REQUEST),
            (Request(Op.BATCH, order=1, count=BATCH_MAX + 1, page=0xFFFF_FFFF), Status.BAD_REQUEST),
            (Request(Op.BATCH, order=top, count=31), Status.BAD_REQUEST),
            (Request(Op.FREE, order=build.max_order, page=build.num_pages), Status.BAD_REQUEST),
        ]
    )
    await group(
        [
            (Request(Op.FREE, order=0, page=build.num_pages), Status.BAD_RANGE),
            (Request(Op.FREE, order=3, page=0xFFFF_FFFF), Status.BAD_RANGE),
            (Request(Op.FREE, order=2, page=6), Status.MISALIGNED),
            (Request(Op.FREE, order=top, page=1 << (top - 1)), Status.MISALIGNED),
        ]
    )

    # Check errors: free blocks, a reserved page and a live block freed at the wrong order
    free_order = max(m for m in range(build.max_order) if bench.model.free_count(m))
    free_page = bench.model.free_blocks(free_order)[-1]
    requests = [(Request(Op.FREE, order=free_order, page=free_page), Status.NOT_ALLOCATED)]
    reserved = [page for page in range(build.num_pages) if bench.model.is_reserved(page)][:1]
    if reserved:
        requests.append((Request(Op.FREE, order=0, page=reserved[0]), Status.NOT_ALLOCATED))
    ticket = await env.do(Request(Op.ALLOC, order=2), stream())
    env.expect(ticket, Status.OK)
    live = ticket.pages[0]
    requests.append((Request(Op.FREE, order=1, page=live), Status.WRONG_ORDER))
    requests.append((Request(Op.FREE, order=0, page=live), Status.WRONG_ORDER))
    requests.append((Request(Op.FREE, order=0, page=live + 1), Status.NOT_ALLOCATED))
    await group(requests)
    ticket = await env.do(Request(Op.FREE, order=2, page=live))
    env.expect(ticket, Status.OK)

    # NO_SPACE is not an error
    await drain_pool(env)
    await env.do(Request(Op.ALLOC, order=0))
    await env.do(Request(Op.BATCH, order=top, count=2))
    await bench.quiesce()
    await bench.expect_read(ERR_LEVEL, 0, " after NO_SPACE responses")
    await bench.check_all(" after NO_SPACE responses")
    await env.free_all()
    await bench.quiesce()
    await bench.finish()


@cocotb.test()
async def test_reg_error_log_overflow(dut):
    bench = await Bench.create(dut, seed=309, budget=60_000, name="error log overflow")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build
    await bench.write(IRQ_STATUS, IRQ_ALL)

    # Decode errors back to back keep acceptance order, so the first eight stay
    for index in range(LOG_DEPTH + 5):
        env.send(decode_error(build, rng), index % env.streams)
    await bench.quiesce()
    if (regs.log.level, regs.log.dropped) != (LOG_DEPTH, 5):
        raise TestbenchError(f"the model holds {regs.log.level} records and dropped {regs.log.dropped}")
    await bench.check_all(" with a full log")

    # The drop count saturates
    for index in range(DROPPED_MAX + 10):
        env.send(decode_error(build, rng), rng.randrange(env.streams))
    await bench.quiesce()
    await bench.expect_read(ERR_DROPPED, DROPPED_MAX, " after more drops than it counts")
    await bench.check_all(" with a saturated drop count")

    # A write clears the drop count when it has byte 0
    await bench.write(ERR_DROPPED, 0xFFFF_FFFF, strobe=0xE)
    await bench.write(ERR_DROPPED, 0, strobe=0x0)
    await bench.expect_read(ERR_DROPPED, DROPPED_MAX, " after writes without byte 0")
    await bench.write(ERR_DROPPED, 0x55)
    await bench.expect_read(ERR_DROPPED, 0, " after a write of 0x55")
    await bench.write(IRQ_STATUS, IRQ_DROPPED | IRQ_ERROR)
    await bench.check_irq(" after clearing ERROR and DROPPED")

    # Three pops make room for three of four check errors
    for _ in range(3):
        info, page = await port.read_many([ERR_INFO, ERR_PAGE])
        problem = regs.log.pop(info, page)
        if problem:
            env.fail(problem)
        await bench.write(ERR_POP, 1)
    for index in range(4):
        env.send(check_error(bench, rng), index % env.streams)
    await bench.quiesce()
    await bench.check_all(" after check errors filled the log again")
    await bench.pop_all()
    await bench.write(ERR_DROPPED, 0)

    # A mixed burst on every stream enters in the order the errors are found
    await bench.write(IRQ_STATUS, IRQ_ALL)
    for index in range(LOG_DEPTH + 4):
        request = decode_error(build, rng) if rng.random() < 0.5 else check_error(bench, rng)
        env.send(request, index % env.streams)
    await bench.quiesce()
    await bench.check_all(" after a mixed burst")
    await bench.pop_all()
    await bench.finish()


async def pop_under_traffic(bench: Bench, stop: list, popped: list) -> None:
    """Read and pop the oldest record whenever there is one, until told to stop."""
    port = bench.port
    while not stop:
        level = await port.read(ERR_LEVEL)
        if level > LOG_DEPTH:
            bench.fail(f"ERR_LEVEL reads {level}")
        if level:
            popped.append(await pop_record(port))
        else:
            await bench.env.cycles(bench.rng.randrange(1, 12))


@cocotb.test()
async def test_reg_error_log_under_traffic(dut):
    bench = await Bench.create(dut, seed=315, budget=60_000, name="error log under traffic")
    env, port, regs = bench.env, bench.port, bench.regs
    build = env.build
    await bench.write(IRQ_STATUS, IRQ_ALL)
    env.set_gaps(0, 2)

    # Errors arrive faster than the pops take them, so some are dropped
    popped: list[tuple[int, int]] = []
    stop: list = []
    first = len(env.scoreboard.history)
    popper = cocotb.start_soon(pop_under_traffic(bench, stop, popped))
    traffic = RandomTraffic(env, build.random_ops // 2, seed=3151 + SEED_OFFSET, error_rate=0.3)
    traffic.start()
    await env.settle()
    traffic.stop()
    stop.append(True)
    await popper
    await bench.quiesce()
    while await port.read(ERR_LEVEL):
        popped.append(await pop_record(port))
    dropped = await port.read(ERR_DROPPED)
    await bench.expect_read(ERR_INFO, 0, " with the log empty")
    await bench.expect_read(ERR_PAGE, 0, " with the log empty")

    # Every record popped is one error, taken in an order the finding rules allow
    records = [record for record in map(error_record, env.scoreboard.history[first:]) if record]
    unused = list(records)
    order = []
    for index, (info, page) in enumerate(popped):
        match = next((r for r in unused if r.info == info and r.page == page), None)
        if match is None:
            status, stream, order, tag = decode_info(info)
            near = [r.describe() for r in unused if r.stream == stream and r.tag == tag][:3]
            env.fail(
                f"popped record {index} (ERR_INFO 0x{info:08x}, ERR_PAGE 0x{page:08x}) is no error of this test; "
                f"errors of stream {stream} with tag {tag}: {near}"
            )
        unused.remove(match)
        order.append(match)
    for later_index, later in enumerate(order):
        for earlier in order[:later_index]:
            if precedes(later, earlier):
                env.fail(f"{later.describe()} was popped after {earlier.describe()}, but must have been found first")
    if len(popped) + dropped != len(records) and dropped < DROPPED_MAX:
        env.fail(f"{len(popped)} records popped and {dropped} dropped, against {len(records)} errors")
    dut._log.info("%d errors: %d popped, %d dropped", len(records), len(popped), dropped)

    # Interrupt bits follow what happened
    irq = await port.read(IRQ_STATUS)
    if bool(irq & IRQ_ERROR) != bool(popped) or bool(irq & IRQ_DROPPED) != bool(dropped):
        env.fail(f"IRQ_STATUS reads 0x{irq:x} after {len(popped)} records and {dropped} drops")
    await bench.write(ERR_DROPPED, 0)
    await bench.write(IRQ_STATUS, IRQ_ALL)
    regs.log.reset()
    await bench.finish()


# Interrupts


def irq_rise(port: RegisterPort, after: int, before: int) -> Optional[int]:
    for cycle in range(after + 1, before):
        if port.irq.get(cycle) and not port.irq.get(cycle - 1):
            return cycle
    return None


async def check_irq_window(bench: Bench, start: int, end: int, value: int, what: str) -> None:
    while bench.env.cycle < end:
        await bench.env.cycles(1)
    for cycle in range(start, end + 1):
        seen = bench.port.irq.get(cycle)
        if seen != value:
            bench.fail(f"o_irq is {seen} in cycle {cycle}, expected {value} {what}")


async def submit_at(env: Env, request: Request, stream: int, cycle: int) -> Ticket:
    """Present a request first in the given cycle."""
    while env.cycle < cycle - 1:
        await RisingEdge(env.dut.i_clk)
        env.raise_error()
    if env.cycle != cycle - 1:
        raise TestbenchError(f"a request for cycle {cycle} was asked for at cycle {env.cycle}")
    request.gap = 0
    return env.send(request, stream)


async def event_cycle(bench: Bench, bit: int, make: Callable[[], Request]) -> tuple[int, int]:
    """Present one request whose error raises bit, with only that bit
    enabled, and return the cycle it was first presented and the cycle of
    its event. The bit is set at the close of the event cycle and o_irq
    follows one cycle later, so o_irq rises two cycles after the event."""
    env, port = bench.env, bench.port
    await env.settle()
    await bench.write(IRQ_ENABLE, bit)
    await bench.write(IRQ_STATUS, IRQ_ALL)
    await env.cycles(4)
    presented = env.cycle + 4
    ticket = await submit_at(env, make(), 0, presented)
    await env.settle()
    await env.cycles(40)
    rise = irq_rise(port, presented, env.cycle)
    if rise is None:
        bench.fail(f"o_irq did not rise within 40 cycles of {ticket.request.describe()} with IRQ_ENABLE 0x{bit:x}")
    return presented, rise - 2


async def placed_write(
    bench: Bench, make: Callable[[], Request], address: int, data: int, latency: int, offset: int
) -> tuple[Ticket, int, int]:
    """Present one request on stream 0 and place a register write offset
    cycles after the event expected latency cycles after that.
    Every interrupt bit is cleared first, so the event cycle shows on o_irq
    as a rise two cycles later. Without a rise it is taken from the
    calibration. Returns the ticket, the write cycle and the event cycle."""
    env, port, regs = bench.env, bench.port, bench.regs
    await env.settle()
    await bench.write(IRQ_STATUS, IRQ_ALL)
    regs.irq_may = 0
    await env.cycles(4)
    presented = env.cycle + 12
    write_cycle = presented + latency + offset
    writing = cocotb.start_soon(port.write(address, data, at=write_cycle))
    ticket = await submit_at(env, make(), 0, presented)
    await writing
    await env.settle()
    await env.cycles(8)
    rise = irq_rise(port, presented - 1, env.cycle)
    event = rise - 2 if rise is not None else presented + latency
    return ticket, write_cycle, event


async def clear_race(bench: Bench, bit: int, make: Callable[[], Request], latency: int, offset: int) -> int:
    """Clear bit in the cycles around the event of one request and check
    who wins. Returns the write cycle minus the event cycle."""
    env, port, regs = bench.env, bench.port, bench.regs
    ticket, write_cycle, event = await placed_write(bench, make, IRQ_STATUS, bit, latency, offset)
    distance = write_cycle - event
    value = await port.read(IRQ_STATUS)
    expected = distance <= 0
    if bool(value & bit) != expected:
        env.fail(
            f"IRQ_STATUS reads 0x{value:x} after a clear of 0x{bit:x} in cycle {write_cycle} and the event of "
            f"{ticket.request.describe()} (accepted at {ticket.accept_cycle}) in cycle {event}; the bit should be "
            f"{'set' if expected else 'clear'}"
        )

    bench.apply_around(distance, lambda: regs.write(IRQ_STATUS, bit, 0xF, bench.model))
    return distance


@cocotb.test()
async def test_reg_irq(dut):
    bench = await Bench.create(dut, seed=310, budget=40_000, name="interrupts")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build

    # Enable and clear timing, with INIT_DONE left over from reset
    await bench.expect_read(IRQ_STATUS, IRQ_INIT_DONE)
    transfer, _ = await bench.write(IRQ_ENABLE, IRQ_ALL & ~IRQ_INIT_DONE)
    await check_irq_window(bench, transfer.cycle, transfer.cycle + 6, 0, "with INIT_DONE set and not enabled")
    transfer, _ = await bench.write(IRQ_ENABLE, IRQ_INIT_DONE)
    await check_irq_window(bench, transfer.cycle, transfer.cycle + 1, 0, "in the cycle after IRQ_ENABLE was written")
    await check_irq_window(bench, transfer.cycle + 2, transfer.cycle + 8, 1, "from two cycles after INIT_DONE was enabled")
    transfer, _ = await bench.write(IRQ_STATUS, IRQ_INIT_DONE)
    await check_irq_window(bench, transfer.cycle, transfer.cycle + 1, 1, "up to the cycle after the clearing write")
    await check_irq_window(bench, transfer.cycle + 2, transfer.cycle + 8, 0, "from two cycles after INIT_DONE was cleared")

    # ERROR follows a record into the log
    await bench.write(IRQ_ENABLE, IRQ_ERROR)
    ticket = await env.do(Request(3, order=0, page=7))
    await bench.quiesce()
    await bench.check_irq(" after one record")
    rise = irq_rise(port, ticket.accept_cycle, env.cycle)
    if rise is None:
        env.fail("o_irq did not rise for an enabled ERROR event")
    await bench.pop_all()

    # LOW_WATER is set in every cycle of a low level, so a clear cannot take it away
    await bench.write(IRQ_ENABLE, IRQ_LOW_WATER)
    await bench.write(IRQ_STATUS, IRQ_ALL)
    await env.cycles(4)

    # The threshold holds from the cycle after its write, WMARK_STATUS follows
    # in that cycle, LOW_WATER is set at its close and o_irq one cycle later.
    start, status, irq = await port.run([Transfer(WMARK, write=True, data=regs.wmark_mask), Transfer(WMARK_STATUS), Transfer(IRQ_STATUS)])
    regs.write(WMARK, regs.wmark_mask, 0xF, bench.model)
    if start.error or status.value != 1:
        env.fail(f"WMARK_STATUS reads 0x{status.value:x} in the cycle after WMARK_0 was set to its maximum")
    if irq.value != IRQ_LOW_WATER:
        env.fail(f"IRQ_STATUS reads 0x{irq.value:x} two cycles after LOW_WATER was set")
    await check_irq_window(bench, start.cycle, start.cycle + 2, 0, "before the LOW_WATER event can show")
    await check_irq_window(bench, start.cycle + 3, start.cycle + 8, 1, "from the cycle after LOW_WATER was set")
    clear, _ = await bench.write(IRQ_STATUS, IRQ_LOW_WATER)
    await bench.expect_read(IRQ_STATUS, IRQ_LOW_WATER, " after clearing LOW_WATER while WMARK_STATUS is not zero")
    await check_irq_window(bench, start.cycle + 3, clear.cycle + 12, 1, "while AVAIL_0 is below WMARK_0 and LOW_WATER is enabled")
    start, status = await port.run([Transfer(WMARK, write=True, data=0), Transfer(WMARK_STATUS)])
    regs.write(WMARK, 0, 0xF, bench.model)
    if start.error or status.value != 0:
        env.fail(f"WMARK_STATUS reads 0x{status.value:x} in the cycle after WMARK_0 was set to 0")
    clear, _ = await bench.write(IRQ_STATUS, IRQ_LOW_WATER)
    await bench.expect_read(IRQ_STATUS, 0, " after clearing LOW_WATER with every threshold at 0")
    await check_irq_window(bench, clear.cycle + 2, clear.cycle + 8, 0, "after LOW_WATER was cleared")

    # A record event in the cycle of the clearing write wins
    distances = {}
    kinds = [("decode", lambda: Request(3, order=rng.randrange(16), page=rng.getrandbits(32)))]
    kinds.append(("check", lambda: check_error(bench, rng)))
    for name, make in kinds:
        presented, event = await event_cycle(bench, IRQ_ERROR, make)
        latency = event - presented
        bench.collect_errors()
        await bench.pop_all()
        dut._log.info("ERROR event of a %s error %d cycles after the request is presented", name, latency)
        for offset in (-1, 0, 1):
            distance = await clear_race(bench, IRQ_ERROR, make, latency, offset)
            distances.setdefault(("ERROR", name), []).append(distance)
            await bench.pop_all()

    # The same for DROPPED, with the log kept full
    for _ in range(LOG_DEPTH):
        env.send(Request(3, order=1))
    await bench.quiesce()
    for name, make in kinds:
        presented, event = await event_cycle(bench, IRQ_DROPPED, make)
        latency = event - presented
        bench.collect_errors()
        dut._log.info("DROPPED event of a %s error %d cycles after the request is presented", name, latency)
        for offset in (-1, 0, 1):
            distance = await clear_race(bench, IRQ_DROPPED, make, latency, offset)
            distances.setdefault(("DROPPED", name), []).append(distance)
    dut._log.info("clearing write minus event cycle, per race: %s", distances)
    for key, values in distances.items():
        if not spread_around(values):
            env.fail(f"the {key[0]} races of a {key[1]} error did not put the clearing write before, in and after the event cycle: {values}")

    await bench.quiesce()
    await bench.write(ERR_DROPPED, 0)
    await bench.pop_all()
    await bench.write(IRQ_ENABLE, 0)
    await bench.finish()


@cocotb.test()
async def test_reg_error_log_races(dut):
    bench = await Bench.create(dut, seed=312, budget=40_000, name="error log races")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    log = regs.log

    def make() -> Request:
        return Request(3, order=rng.randrange(16), page=rng.getrandbits(32))

    async def fill() -> None:
        while log.level < LOG_DEPTH:
            env.send(make())
            await bench.quiesce()

    await fill()
    presented, event = await event_cycle(bench, IRQ_DROPPED, make)
    latency = event - presented
    bench.collect_errors()
    dut._log.info("a record meets the full log %d cycles after the request is presented", latency)
    await bench.write(IRQ_ENABLE, IRQ_ERROR | IRQ_DROPPED)

    async def race(address: int, data: int, offset: int, apply: Callable[[], None]) -> tuple[int, int]:
        """Write offset cycles from a record's arrival at the full log, and
        return the write and arrival cycles."""
        _, write_cycle, event = await placed_write(bench, make, address, data, latency, offset)
        bench.apply_around(write_cycle - event, apply)
        await bench.quiesce()
        return write_cycle, event

    # A pop in the arrival cycle makes room first
    distances = {"pop": [], "clear": []}
    for offset in (-1, 0, 1, 0):
        await fill()
        dropped = log.dropped
        write_cycle, event = await race(ERR_POP, 1, offset, log.pop_head)
        distances["pop"].append(write_cycle - event)
        level, seen = await port.read_many([ERR_LEVEL, ERR_DROPPED])
        if (level, seen) != (log.level, log.dropped):
            env.fail(
                f"ERR_LEVEL {level} and ERR_DROPPED {seen} after a pop in cycle {write_cycle} and a record arriving in "
                f"cycle {event} at a full log with {dropped} dropped, expected {log.level} and {log.dropped}"
            )
        await bench.check_all(" after a pop race")

    # A drop in the cycle of a write to ERR_DROPPED is counted after the clear
    for offset in (-1, 0, 1, 0):
        await fill()
        write_cycle, event = await race(ERR_DROPPED, 0, offset, log.clear_dropped)
        distances["clear"].append(write_cycle - event)
        seen = await port.read(ERR_DROPPED)
        if seen != log.dropped:
            env.fail(
                f"ERR_DROPPED reads {seen} after a write in cycle {write_cycle} and a drop in cycle {event}, "
                f"expected {log.dropped}"
            )
        await bench.check_all(" after an ERR_DROPPED race")
    dut._log.info("write cycle minus arrival cycle, per race: %s", distances)
    for name, values in distances.items():
        if not spread_around(values):
            env.fail(f"the {name} races did not put the write before, in and after the arrival cycle: {values}")

    await bench.pop_all()
    await bench.write(ERR_DROPPED, 0)
    await bench.write(IRQ_ENABLE, 0)
    await bench.finish()


async def error_latency(bench: Bench, make: Callable[[], Request]) -> int:
    """Cycles from acceptance to the ERROR event of one request in an idle engine."""
    env, port = bench.env, bench.port
    await bench.write(IRQ_ENABLE, IRQ_ERROR)
    await bench.write(IRQ_STATUS, IRQ_ALL)
    await env.cycles(4)
    ticket = await env.do(make())
    await env.cycles(40)
    rise = irq_rise(port, ticket.accept_cycle, env.cycle)
    if rise is None:
        bench.fail(f"o_irq did not rise for {ticket.request.describe()} with ERROR enabled")
    await bench.quiesce()
    await bench.pop_all()
    return rise - 2 - ticket.accept_cycle


@cocotb.test()
async def test_reg_error_log_tie(dut):
    bench = await Bench.create(dut, seed=313, budget=30_000, name="error log tie")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build
    other = 1 if env.streams > 1 else 0

    def decode() -> Request:
        return Request(3, order=rng.randrange(16), page=rng.getrandbits(32))

    def check() -> Request:
        return check_error(bench, rng)

    check_latency = await error_latency(bench, check)
    decode_latency = await error_latency(bench, decode)
    dut._log.info("ERROR events %d cycles after acceptance for a check error, %d for a decode error", check_latency, decode_latency)

    # A FREE found bad in the engine, then a decode error timed to be found d cycles after it
    seen = []
    for offset in (-2, -1, 0, 1, 2, 0):
        await env.settle()
        start = env.cycle + 12
        first = await submit_at(env, check(), 0, start)
        second = await submit_at(env, decode(), other, start + 1 + check_latency - decode_latency + offset)
        await env.settle()
        found = (second.accept_cycle + decode_latency) - (first.accept_cycle + check_latency)
        seen.append(found)
        await bench.quiesce()
        info = await port.read(ERR_INFO)
        head = Status(info & 0x7)
        expected = Status.BAD_REQUEST if found < 0 else Status.NOT_ALLOCATED
        if head != expected:
            env.fail(
                f"the log starts with {head.name}, expected {expected.name}: check error accepted at {first.accept_cycle}, "
                f"decode error at {second.accept_cycle}, so the decode error is found {found} cycles after the check error"
            )
        await bench.pop_all()
    dut._log.info("decode minus check finding cycle, per pair: %s", seen)
    if not spread_around(seen):
        env.fail(f"the pairs did not put the decode error before, with and after the check error: {seen}")
    await bench.write(IRQ_ENABLE, 0)
    await bench.finish()


# Record arrival and response order


async def error_arrival(bench: Bench, kind: str, request: Request) -> None:
    """ERR_LEVEL and IRQ_STATUS read in every cycle around one error, over
    two runs a register, with ERROR enabled and o_irq sampled in every cycle.
    The same request serves every run, so its arrival keeps its distance from
    the presentation. The bit is set at the end of the arrival cycle, a read
    with its setup in the next cycle returns it and o_irq rises one cycle
    later."""
    env, port, regs = bench.env, bench.port, bench.regs
    reads = (free_bound(env.build.max_order) + 8) // 2 + 2
    seen: dict[str, set[int]] = {}
    wrong = []

    for address in (ERR_LEVEL, IRQ_STATUS):
        for phase in (0, 1):
            await bench.quiesce()
            await bench.pop_all()
            await bench.write(IRQ_ENABLE, IRQ_ERROR)
            await bench.write(IRQ_STATUS, IRQ_ALL)
            await env.cycles(4)
            if env.scoreboard.expected[0]:
                raise TestbenchError("stream 0 still has a response outstanding")

            presented = env.cycle + 6
            reader = cocotb.start_soon(port.run([Transfer(address) for _ in range(reads)], at=presented + phase))
            ticket = await submit_at(env, copy_request(request), 0, presented)
            transfers = await reader
            await env.settle()
            env.expect(ticket, Status.BAD_REQUEST if kind == "decode" else Status.NOT_ALLOCATED)
            # A response is written in the cycle before it first shows valid
            arrival = ticket.accept_cycle + 1 if kind == "decode" else ticket.response_cycle - 1
            what = (
                f"{kind} error {ticket.request.describe()} accepted at cycle {ticket.accept_cycle}, response valid from "
                f"{ticket.response_cycle}, record due in cycle {arrival}"
            )

            for transfer in transfers:
                setup = transfer.cycle - 1
                due = setup > arrival
                expected = int(due) if address == ERR_LEVEL else IRQ_ERROR * due
                if transfer.error or transfer.value != expected:
                    wrong.append(f"{what}: {regs.name(address)} with setup cycle {setup} read 0x{transfer.value:x}, expected 0x{expected:x}")
                seen.setdefault(regs.name(address), set()).add(setup - arrival)
            for cycle in range(presented - 1, transfers[-1].cycle + 1):
                expected = int(cycle >= arrival + 2)
                if port.irq.get(cycle) != expected:
                    wrong.append(f"{what}: o_irq {port.irq.get(cycle)} in cycle {cycle}, expected {expected}")
            env.dut._log.info("%s: %s read around the arrival, phase %d", what, regs.name(address), phase)

    for name, offsets in sorted(seen.items()):
        if not {-1, 0, 1} <= offsets:
            env.fail(f"the {name} reads around a {kind} error missed a setup cycle next to the arrival, offsets seen {sorted(offsets)}")
    for line in wrong:
        env.dut._log.error("%s", line)
    if wrong:
        env.fail(f"{len(wrong)} reads or o_irq samples differ from the arrival of a {kind} error: " + "; ".join(wrong[:4]))
    await bench.quiesce()
    await bench.pop_all()
    await bench.write(IRQ_ENABLE, 0)


@tkv_test()
async def test_reg_decode_error_arrival(dut):
    """A decode error's record arrives in the cycle that starts at the edge
    that accepts its request."""
    bench = await Bench.create(dut, seed=321, budget=10_000, name="decode error arrival")
    rng = bench.rng
    await error_arrival(bench, "decode", Request(3, order=rng.randrange(16), page=rng.getrandbits(32)))
    await bench.finish()


@tkv_test()
async def test_reg_check_error_arrival(dut):
    """A FREE answered NOT_ALLOCATED leaves its record in the cycle in which
    its response is written, the cycle before the first in which it is
    valid, because stream 0 has no older response waiting."""
    bench = await Bench.create(dut, seed=322, budget=10_000, name="check error arrival")
    await error_arrival(bench, "check", check_error(bench, bench.rng))
    await bench.finish()


@tkv_test(not_run=lambda build: "one response slot per stream" if build.rsp_slots < 2 else None)
async def test_reg_response_behind_older(dut):
    """Two requests on stream 0 with i_rsp_ready low until STATUS.IDLE shows
    both responses written. The first is then taken, and the second must be
    valid in the cycle after. STATUS is read in every cycle while the first
    waits to be written, where IDLE must read 0."""
    bench = await Bench.create(dut, seed=323, budget=20_000, name="response behind older")
    env, port = bench.env, bench.port
    build = env.build
    monitor = env.monitors[0]
    wait = max(ALLOC_BOUND, free_bound(build.max_order)) + 4
    pairs = [
        (lambda: Request(Op.ALLOC, order=0), lambda: Request(Op.ALLOC, order=1)),
        (lambda: Request(Op.BATCH, order=0, count=4), lambda: Request(Op.FREE, order=0, page=live[-1])),
        (lambda: Request(Op.ALLOC, order=0), lambda: Request(3, order=0)),
    ]
    live: list[int] = []
    checked = 0

    for index, (first_make, second_make) in enumerate(pairs * 2):
        phase = index // len(pairs)
        await bench.quiesce()
        if not live:
            ticket = await env.do(Request(Op.ALLOC, order=0))
            env.expect(ticket, Status.OK)
            live.extend(ticket.pages)
        await env.cycles(4)

        monitor.ready_probability = 0.0
        presented = env.cycle + 6
        reader = cocotb.start_soon(port.run([Transfer(STATUS) for _ in range(12)], at=presented + phase))
        first = await submit_at(env, first_make(), 0, presented)
        request = second_make()
        request.gap = 0
        second = env.send(request, 0)
        transfers = await reader
        while second.accept_cycle is None:
            await env.cycles(1)
        while env.cycle < second.accept_cycle + wait:
            await env.cycles(1)
        status = await port.read(STATUS)
        if not status & STATUS_IDLE:
            env.fail(f"STATUS reads 0x{status:x} {env.cycle - second.accept_cycle} cycles after the second request was accepted")
        if monitor.held is None or first.done or second.done:
            raise TestbenchError("the first response is not waiting at the port with ready held low")

        await mid_cycle(env)
        monitor.ready_probability = 1.0
        release = env.cycle + 1
        await env.settle()
        what = f"{timeline([first, second])}, ready held low up to cycle {release - 1}"
        if first.taken_cycle != release:
            env.fail(f"{what}: the first response was taken at cycle {first.taken_cycle}, expected {release}")
        if second.response_cycle != first.taken_cycle + 1:
            env.fail(f"{what}: the second response was valid from cycle {second.response_cycle}, expected {first.taken_cycle + 1}")
        if first.request.op != Op.FREE and first.status == Status.OK:
            live.extend(first.pages)
        if second.request.op == Op.FREE:
            live.pop()

        for transfer in transfers:
            setup = transfer.cycle - 1
            if first.accept_cycle < setup < first.response_cycle:
                checked += 1
                if transfer.value & STATUS_IDLE:
                    env.fail(f"{what}: STATUS.IDLE reads 1 in cycle {setup}, before the first response is written")
        dut._log.info("%s: second response valid in the cycle after the first was taken", what)

    if not checked:
        env.fail("no STATUS read fell between the first request's acceptance and its response")
    await bench.quiesce()
    await bench.finish()


@cocotb.test(skip=known_issue("test_reg_status_idle"))
async def test_reg_status_idle(dut):
    bench = await Bench.create(dut, seed=314, budget=20_000, name="status idle")
    env, port = bench.env, bench.port
    build = env.build
    top = build.max_order - 1

    # STATUS read every cycle around one request, by two interleaved bursts
    checked = 0
    wrong: list[tuple[str, int, int, int]] = []
    live: list[tuple[int, int]] = []
    kinds = [
        lambda: Request(Op.ALLOC, order=0),
        lambda: Request(Op.BATCH, order=1, count=BATCH_MAX),
        lambda: Request(Op.FREE, order=live[-1][1], page=live.pop()[0]) if live else Request(Op.ALLOC, order=top),
        lambda: Request(3, order=2),
        lambda: Request(Op.FREE, order=0, page=build.num_pages + 5),
    ]
    for make in kinds * 2:
        for phase in (0, 1):
            await env.settle()
            presented = env.cycle + 6
            reads = cocotb.start_soon(port.run([Transfer(STATUS) for _ in range(16)], at=presented + phase))
            ticket = await submit_at(env, make(), 0, presented)
            transfers = await reads
            await env.settle()
            if ticket.request.op != Op.FREE and ticket.status == Status.OK:
                live.extend((page, ticket.request.order) for page in ticket.pages)
            accept, response = ticket.accept_cycle, ticket.response_cycle
            for transfer in transfers:
                # A read shows its setup cycle
                setup = transfer.cycle - 1
                waiting = accept < setup < response
                if bool(transfer.value & STATUS_IDLE) == waiting:
                    wrong.append((ticket.request.describe(), setup - accept, response - accept, transfer.value))
                checked += 1
            idle_from = [t.cycle - 1 - accept for t in transfers if t.value & STATUS_IDLE and t.cycle - 1 >= response]
            dut._log.info(
                "%s: response valid from A+%d, first read with IDLE 1 at or after it shows A+%s",
                ticket.request.describe(),
                response - accept,
                idle_from[0] if idle_from else "none",
            )

    if wrong:
        listing = "; ".join(f"{name}: STATUS 0x{value:x} for cycle A+{at}, response valid from A+{valid}" for name, at, valid, value in wrong[:8])
        env.fail(f"{len(wrong)} of {checked} STATUS reads disagree with the acceptance cycle A and the response cycle: {listing}")

    # A response that waits to be taken does not count
    env.monitors[0].ready_probability = 0.0
    ticket = env.send(Request(Op.ALLOC, order=0))
    while env.monitors[0].held is None:
        await env.cycles(1)
    await env.cycles(4)
    await bench.expect_read(STATUS, STATUS_IDLE, " while a valid response is not taken")
    if ticket.done:
        raise TestbenchError("the response was taken with ready held low")
    env.monitors[0].ready_probability = 1.0
    dut._log.info("%d STATUS reads checked against acceptance and response cycles", checked)
    await bench.quiesce()
    await bench.finish()


# Reinitialization


def new_ranges(build, rng: random.Random) -> list[tuple[int, int]]:
    """Unaligned ranges: one odd, one overlapping it, one running past the
    pool and one whose end passes 2^32, which must not wrap to page 0."""
    pages = build.num_pages
    base = rng.randrange(pages // 8, pages // 2) | 1
    count = rng.randrange(3, pages // 16)
    ranges = [
        (base, count),
        (base + count // 2 + 1, rng.randrange(count // 2 + 2, count + 200)),
        (pages - rng.randrange(1, 40), rng.randrange(40, 5000)),
        ((1 << 32) - rng.randrange(1, 64), rng.randrange(64, 4096)),
    ]
    return (ranges + [(rng.randrange(pages), 0)] * build.num_rsv)[: build.num_rsv]


def second_ranges(build, rng: random.Random) -> list[tuple[int, int]]:
    """Page 0 reserved, an empty range and two small unaligned ones."""
    pages = build.num_pages
    ranges = [
        (0, rng.randrange(1, 6)),
        (rng.randrange(pages), 0),
        (rng.randrange(pages // 2, pages) | 2, rng.randrange(1, 70)),
        (rng.randrange(64, pages // 2) | 1, rng.randrange(1, 600)),
    ]
    return (ranges + [(0, 0)] * build.num_rsv)[: build.num_rsv]


async def check_new_pool(bench: Bench, what: str, give_back: bool = True) -> None:
    """The pool must be exactly the initial pool of the ranges: counts first,
    then every block allocated against the model and, with give_back, given
    back. Giving back 2^20 pages takes one FREE a block, so a test that ends
    there can leave the pool drained."""
    env = bench.env
    if not bench.model.is_initial():
        raise TestbenchError("the model is not at its initial pool")
    await bench.quiesce()
    await env.check_free_counts()
    await bench.check_all(what)
    await drain_pool(env)
    for order in range(env.build.max_order):
        ticket = await env.do(Request(Op.ALLOC, order=order))
        env.expect(ticket, Status.NO_SPACE)
    await bench.quiesce()
    await bench.check_all(what + " with every block allocated")
    if not give_back:
        return
    await env.free_all()
    await bench.quiesce()
    await bench.check_all(what + " after allocating and freeing the whole pool")


@cocotb.test(skip=known_issue("test_reg_reinit"))
async def test_reg_reinit(dut):
    bench = await Bench.create(dut, seed=311, budget=150_000, name="reinitialization")
    env, port, regs = bench.env, bench.port, bench.regs
    rng = bench.rng
    build = env.build

    # State that REINIT must keep
    for m in range(build.max_order):
        await bench.write(WMARK + 4 * m, rng.choice([0, 0, 1, 3]))
    await bench.write(IRQ_ENABLE, IRQ_INIT_DONE)
    for _ in range(3):
        await env.do(decode_error(build, rng), rng.randrange(env.streams))
    await bench.quiesce()
    await bench.write(IRQ_STATUS, IRQ_ALL)

    # New ranges are written under traffic and change nothing yet
    ranges = new_ranges(build, rng)
    traffic = RandomTraffic(env, build.random_ops, seed=3111 + SEED_OFFSET)
    env.set_gaps(0, 2)
    env.set_backpressure([1.0, 0.5, 0.8, 0.3][: env.streams])
    traffic.start()
    await env.cycles(60)
    await write_ranges(bench, ranges)
    for i, (base, count) in enumerate(ranges):
        await bench.expect_read(RSV_BASE + 4 * i, base)
        await bench.expect_read(RSV_COUNT + 4 * i, count)
    regs.irq_may |= IRQ_LOW_WATER | IRQ_ERROR | IRQ_DROPPED
    await env.cycles(60)

    # Requests queued on every stream meet the REINIT write, and stream 0 holds
    # its responses, so more than its slots' worth of them wait at its port
    traffic.stop()
    for s in range(env.streams):
        for _ in range(build.rsp_slots + 2 if s == 0 else 2):
            env.send(Request(Op.ALLOC, order=rng.randrange(build.max_order)), s)
    env.monitors[0].ready_probability = 0.0
    await env.cycles(3)
    expected = len(regs.pool_model().initial_blocks)
    before = len(env.scoreboard.history)
    await bench.reinit(expected_cycles=build.num_pages // 64 + 2 * expected)
    write_cycle, done_cycle = bench.last_reinit
    env.monitors[0].ready_probability = 1.0
    value = await port.read(IRQ_STATUS)
    if not value & IRQ_INIT_DONE:
        env.fail(f"IRQ_STATUS reads 0x{value:x} after the rebuild, without INIT_DONE")
    await env.cycles(4)
    if irq_rise(port, write_cycle, env.cycle) is None:
        env.fail("o_irq did not rise for INIT_DONE with only INIT_DONE enabled")
    await env.settle()
    held = [t for t in env.scoreboard.history[before:] if t.accept_cycle > write_cycle]
    dut._log.info(
        "reserved ranges %s give %d initial blocks, %d requests were held across the rebuild",
        ranges,
        expected,
        len(held),
    )
    if not held:
        env.fail("no request was waiting at the ports during the rebuild, so the acceptance stop was not exercised")

    # Held requests ran on the new pool, and so does new traffic
    await bench.quiesce()
    await bench.check_all(" after the rebuild under traffic")
    traffic = RandomTraffic(env, build.random_ops // 2, seed=3112 + SEED_OFFSET)
    traffic.start()
    await env.settle()
    traffic.stop()
    await env.free_all()
    await bench.quiesce()
    await bench.pop_all()
    await bench.write(ERR_DROPPED, 0)
    await bench.write(IRQ_STATUS, IRQ_ALL)
    regs.irq_may = 0
    await check_new_pool(bench, " on the first new pool")

    # Idle rebuilds: two single writes, then one with a second REINIT and a zero write inside it
    await write_ranges(bench, second_ranges(build, rng))
    await bench.reinit()
    await check_new_pool(bench, " on the second new pool")
    single = await bench.reinit()
    double = await bench.reinit(second_write_at=0.5, zero_write_at=0.25, expected_cycles=single)
    # Polls are six cycles apart, so two polls of slack
    if double > single + 12:
        env.fail(f"a second REINIT write during the rebuild stretched it from {single} to {double} cycles")
    await check_new_pool(bench, " after the rebuild with a second write")

    # Reset brings the parameter ranges back
    await env.reset()
    bench.after_reset()
    await bench.check_all(" after reset")
    await env.check_free_counts()
    dut._log.info("rebuild lengths %s cycles", bench.reinit_durations)
    await env.finish()


async def write_ranges_in_build(bench: Bench, ranges: list[tuple[int, int]], what: str) -> list[Transfer]:
    """Every range register written back to back and then read back, meant
    to fall inside a build. Returns the transfers, whose cycles the caller
    checks against the last STATUS read with INIT_BUSY 1."""
    regs = bench.regs
    writes = []
    for i, (base, count) in enumerate(ranges):
        writes.append(Transfer(RSV_BASE + 4 * i, write=True, data=base))
        writes.append(Transfer(RSV_COUNT + 4 * i, write=True, data=count))
    await bench.port.run(writes)
    for transfer in writes:
        if transfer.error:
            bench.fail(f"{what}: the write of 0x{transfer.data:x} to {regs.name(transfer.address)} in cycle {transfer.cycle} returned PSLVERR")
        regs.write(transfer.address, transfer.data, transfer.strobe, bench.model)
    reads = await bench.port.run([Transfer(transfer.address) for transfer in writes])
    for transfer in reads:
        expected = regs.expected(transfer.address, bench.model)
        if transfer.error or transfer.value != expected:
            bench.fail(
                f"{what}: {regs.name(transfer.address)} reads 0x{transfer.value:x} with PSLVERR {transfer.error} in cycle "
                f"{transfer.cycle}, expected 0x{expected:x} right after its write"
            )
    return writes + reads


def inside_build(bench: Bench, transfers: list[Transfer], start: int, what: str) -> None:
    """The transfers must fall after the start of the build and before the
    last STATUS read that returned INIT_BUSY 1."""
    last_busy = bench.env.init_busy_before
    first = min(transfer.cycle for transfer in transfers)
    last = max(transfer.cycle for transfer in transfers)
    if last_busy is None or not start < first <= last < last_busy:
        raise TestbenchError(
            f"{what}: the range accesses ran in cycles {first} to {last}, the build started at cycle {start} and "
            f"STATUS.INIT_BUSY last read 1 for cycle {last_busy}, so they did not fall inside the build"
        )


def distinct_ranges(bench: Bench, make: Callable, taken: list[list[tuple[int, int]]]) -> list[tuple[int, int]]:
    """Ranges whose initializer walk differs from every walk in taken, so
    that both the pool and the build time tell them apart."""
    build = bench.build
    walks = [init_walk(BuddyModel(build.num_pages, build.max_order, reserved=ranges)) for ranges in taken]
    for _ in range(16):
        ranges = make(build, bench.rng)
        if init_walk(BuddyModel(build.num_pages, build.max_order, reserved=ranges)) not in walks:
            return ranges
    raise TestbenchError(f"16 draws of reserved ranges found none whose walk differs from {walks}")


async def check_build(bench: Bench, misses: int, what: str, give_back: bool = True) -> None:
    """The build must have taken the time of the ranges at its start and
    built their pool. misses is the count of initialization misses before it."""
    env = bench.env
    if len(env.init_misses) > misses:
        env.fail(f"{what} did not take the time of the ranges at its start: {env.init_misses[misses]}")
    try:
        await check_new_pool(bench, " after " + what, give_back)
    except TestbenchError as error:
        raise TestbenchError(f"{what} did not build the pool of the ranges at its start: {error}") from error


async def write_in_reinit(bench: Bench, ranges: list[tuple[int, int]], what: str) -> list[Transfer]:
    """The range writes, from the cycle after the CTRL.REINIT write of bench.reinit."""
    while bench.reinit_cycle is None:
        await RisingEdge(bench.env.dut.i_clk)
    return await write_ranges_in_build(bench, ranges, what)


@tkv_test()
async def test_reg_rsv_write_during_reset_build(dut):
    """Writes of every RSV_BASE_i and RSV_COUNT_i while STATUS.INIT_BUSY
    reads 1 in the build after a reset. Each write returns no PSLVERR and
    reads back at once. The build keeps the parameter ranges, in its pool
    and in its time, and the next REINIT builds the written ranges."""
    bench = await Bench.create(dut, seed=316, budget=100_000, name="range writes during the build after reset")
    env = bench.env
    parameters = list(bench.regs.parameter_ranges)
    written = distinct_ranges(bench, new_ranges, [parameters])

    # Writes right after the reset release
    misses = len(env.init_misses)
    resetting = cocotb.start_soon(env.reset())
    while not env.initializing or env.in_reset:
        await RisingEdge(dut.i_clk)
    release = env.release_cycle
    bench.after_reset()
    transfers = await write_ranges_in_build(bench, written, "build after reset")
    await resetting
    inside_build(bench, transfers, release, "build after reset")
    dut._log.info("ranges %s written in cycles %d to %d of the build after the reset", written, transfers[0].cycle, transfers[-1].cycle)
    await check_build(bench, misses, "the build after reset with range writes")

    misses = len(env.init_misses)
    await bench.reinit()
    await check_build(bench, misses, "the REINIT after them", give_back=False)
    await bench.finish()


@tkv_test()
async def test_reg_rsv_write_during_reinit_build(dut):
    """Writes of every RSV_BASE_i and RSV_COUNT_i while STATUS.INIT_BUSY
    reads 1 in a build started by CTRL.REINIT. Each write returns no
    PSLVERR and reads back at once. The build keeps the ranges of the
    REINIT write, in its pool and in its time, and the next REINIT builds
    the written ranges. Writes in a build that a reset follows are lost,
    and the REINIT after the reset builds the parameter ranges."""
    bench = await Bench.create(dut, seed=317, budget=150_000, name="range writes during a build after REINIT")
    env = bench.env
    parameters = list(bench.regs.parameter_ranges)
    started = distinct_ranges(bench, second_ranges, [parameters])
    during = distinct_ranges(bench, new_ranges, [parameters, started])
    lost = distinct_ranges(bench, second_ranges, [parameters, started, during])

    # Build of the ranges written before the REINIT
    await write_ranges(bench, started)
    misses = len(env.init_misses)
    writer = cocotb.start_soon(write_in_reinit(bench, during, "build after REINIT"))
    await bench.reinit()
    transfers = await writer
    inside_build(bench, transfers, bench.last_reinit[0], "build after REINIT")
    dut._log.info("ranges %s written in cycles %d to %d of the build of %s", during, transfers[0].cycle, transfers[-1].cycle, started)
    await check_build(bench, misses, "the build after REINIT with range writes")

    misses = len(env.init_misses)
    await bench.reinit()
    await check_build(bench, misses, "the REINIT after them")

    # Writes in a build that a reset follows
    misses = len(env.init_misses)
    writer = cocotb.start_soon(write_in_reinit(bench, lost, "build before a reset"))
    await bench.reinit()
    transfers = await writer
    inside_build(bench, transfers, bench.last_reinit[0], "build before a reset")
    if len(env.init_misses) > misses:
        env.fail(f"the build before a reset did not take the time of the ranges at its start: {env.init_misses[misses]}")
    await bench.quiesce()
    await env.check_free_counts()
    await bench.check_all(" after range writes in the build before a reset")
    await env.reset()
    bench.after_reset()
    await bench.check_all(" after the reset that follows range writes in a build")
    await env.check_free_counts()
    misses = len(env.init_misses)
    await bench.reinit()
    await check_build(bench, misses, "the REINIT after the reset", give_back=False)
    await bench.finish()


# The REINIT write falls this many cycles after the volley rises. Several
# streams take one acceptance a cycle from two cycles after the rise, and a
# lone stream one every other cycle from the next cycle, so it presents its
# fourth request in the write cycle. An ALLOC in an idle engine is answered
# after five cycles, so at least two accepted requests are still unanswered.
VOLLEY_WRITE_DELAY = 6
VOLLEY_DEPTH = 4
VOLLEY_KINDS = (Op.ALLOC, Op.BATCH, Op.FREE)


def volley(env: Env, rng: random.Random, present: int) -> None:
    """Requests back to back on every idle stream from the given cycle, the
    operations turned by one from each stream to the next. A FREE takes a
    live block, or becomes an ALLOC once none is left."""
    build = env.build
    live = sorted(env.model.live.items())
    rng.shuffle(live)
    weights = order_weights(build.max_order)
    for stream in range(env.streams):
        for index in range(VOLLEY_DEPTH):
            op = VOLLEY_KINDS[(stream + index) % len(VOLLEY_KINDS)]
            gap = present - env.cycle - 1 if index == 0 else 0
            order = rng.choices(range(build.max_order), weights)[0]
            if op == Op.FREE and live:
                page, order = live.pop()
                request = Request(Op.FREE, order=order, page=page, gap=gap)
            elif op == Op.BATCH:
                request = Request(Op.BATCH, order=order, count=rng.randint(2, 6), gap=gap)
            else:
                request = Request(Op.ALLOC, order=order, gap=gap)
            env.send(request, stream)


@cocotb.test()
async def test_reg_reinit_under_traffic(dut):
    """One rebuild written while every stream presents back to back, with an
    ALLOC, a BATCH and a FREE among the requests in flight or held at the
    write. Older requests must be answered on the old pool before the
    rebuild ends and held ones on the new pool, and the new pool must be
    exactly the initial one. The pool is drained, not given back, to keep
    the full size short."""
    bench = await Bench.create(dut, seed=313, budget=30_000, name="reinitialization under traffic")
    env = bench.env
    rng = bench.rng
    env.set_gaps(0, 0)
    env.set_backpressure([1.0] * env.streams)

    # Live blocks for the FREEs
    traffic = RandomTraffic(env, 20 + 10 * env.streams, seed=3131 + SEED_OFFSET, error_rate=0.0)
    traffic.start()
    await env.cycles(40)
    traffic.stop()
    await env.settle()

    # Volley on every stream and traffic behind it, through the rebuild
    present = env.cycle + 8
    write = present + VOLLEY_WRITE_DELAY
    volley(env, rng, present)
    behind = RandomTraffic(env, 10 * env.streams, seed=3132 + SEED_OFFSET, error_rate=0.0)
    behind.start()
    old_pool = env.model
    misses = len(env.init_misses)
    await bench.reinit(at=write)
    last_busy = env.init_last_busy

    # Rebuild time, with W bounded from the ports
    if env.reinit_wait_range is None or last_busy is None:
        env.fail(f"the rebuild after the REINIT write of cycle {write} was not timed")
    if len(env.init_misses) > misses:
        env.fail(env.init_misses[-1])
    low, high = env.reinit_wait_range
    if low < 2:
        env.fail(f"the ports show the engine idle at the REINIT write of cycle {write} (W from {low} to {high}), so the rebuild waited for nothing")
    await env.settle()
    behind.stop()

    # What met the write, as the ports saw it
    history = env.scoreboard.history
    in_flight = [t for t in history if t.accept_cycle <= write and (t.response_cycle is None or t.response_cycle > write)]
    held = [t for t in history if t.present_cycle is not None and t.present_cycle <= write < t.accept_cycle]
    met = in_flight + held
    kinds = {Op(t.request.op) for t in met}
    streams = {t.stream for t in met}
    dut._log.info(
        "REINIT written at cycle %d with W from %d to %d: in flight %s, held %s",
        write,
        low,
        high,
        timeline(in_flight) or "none",
        timeline(held) or "none",
    )
    if len(in_flight) < 2 or not held or not kinds.issuperset(VOLLEY_KINDS) or len(streams) < min(3, env.streams):
        env.fail(
            f"the REINIT write of cycle {write} met {len(in_flight)} requests in flight and {len(held)} held, "
            f"of kinds {sorted(k.name for k in kinds)} on streams {sorted(streams)}, short of an ALLOC, a BATCH and a FREE "
            f"on {min(3, env.streams)} streams with two in flight and one held"
        )

    # Older requests answered on the old pool before the rebuild ended
    late = [t for t in in_flight if t.response_cycle > last_busy]
    if late:
        env.fail(
            f"{late[0].request.describe()} on stream {late[0].stream}, accepted at cycle {late[0].accept_cycle} before the REINIT "
            f"write of cycle {write}, was answered at cycle {late[0].response_cycle}, after STATUS.INIT_BUSY read 1 for cycle {last_busy}"
        )

    # Blocks live at the write are gone from the new pool
    frees = [env.send(Request(Op.FREE, order=order, page=page), lane(env, index)) for index, (page, order) in enumerate(sorted(old_pool.live.items()))]
    await env.settle()
    gone = sum(1 for t in frees if t.status == Status.NOT_ALLOCATED)
    dut._log.info("%d blocks live at the write were freed after the rebuild, %d of them answered NOT_ALLOCATED", len(frees), gone)
    if not gone:
        env.fail("no FREE of a block live at the REINIT write met the block discarded")

    await env.free_all()
    await check_new_pool(bench, " after the rebuild under traffic", give_back=False)
    await env.finish()


# STATUS.IDLE and REINIT behind an acceptance


@tkv_test()
async def test_status_idle_after_acceptance(dut):
    """STATUS reads whose setup cycle falls one to four cycles after the
    acceptance of a lone ALLOC, FREE or BATCH on an idle engine. While the
    request waits for its response, IDLE must read 0."""
    env = await Env.create(dut, seed=710, budget=100_000, name="status idle after acceptance")
    port = RegisterPort(env, 7101)
    hits: Counter[int] = Counter()

    for kind in ("alloc", "free", "batch"):
        for offset in (1, 2, 3, 4):
            request = await prepare(env, kind)
            await quiet_engine(env)
            if not (await env.apb.read(ADDR_STATUS)) & STATUS_IDLE:
                env.fail("STATUS.IDLE reads 0 on an engine with nothing outstanding")
            planned = env.cycle + 8
            probe = await present_at(env, copy_request(request), 0, planned)
            await env.settle()
            delay = probe.accept_cycle - planned
            await env.free_all()

            request = await prepare(env, kind)
            await quiet_engine(env)
            planned = env.cycle + 8
            reader = cocotb.start_soon(port.run([Transfer(ADDR_STATUS)], at=planned + delay + offset + 1))
            ticket = await present_at(env, request, 0, planned)
            transfer = (await reader)[0]
            await env.settle()
            after = transfer.cycle - 1 - ticket.accept_cycle
            idle = bool(transfer.value & STATUS_IDLE)
            dut._log.info(
                "%s accepted at %d, answered after %d cycles, STATUS read with its setup %d cycles after the acceptance shows IDLE %d",
                ticket.request.describe(),
                ticket.accept_cycle,
                ticket.latency,
                after,
                idle,
            )
            if 1 <= after < ticket.latency:
                hits[after] += 1
                if idle:
                    env.fail(
                        f"STATUS.IDLE reads 1 in cycle {transfer.cycle - 1}, {after} cycles after {ticket.request.describe()} was "
                        f"accepted at cycle {ticket.accept_cycle} and {ticket.latency - after} cycles before its response"
                    )
            await env.free_all()
    if not hits[1]:
        env.fail("no STATUS read had its setup in the cycle after an acceptance")
    dut._log.info("STATUS reads while a request waited, by cycles after its acceptance: %s", dict(sorted(hits.items())))
    await env.finish()
