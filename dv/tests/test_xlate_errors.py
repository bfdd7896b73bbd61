"""Bus and protocol errors on the translation unit's AXI port."""

from __future__ import annotations

import random

from test_xlate_review import reads_of
from tkv_xlate_env import TrafficMix, XlateEnv, fill_tables, random_traffic, xlate_test
from tkv_xlate_model import (
    IRQ_BUS_ERROR,
    IRQ_DROPPED,
    IRQ_PROTOCOL,
    REG_ERR_BLOCK,
    REG_ERR_DROPPED,
    REG_ERR_INFO,
    REG_ERR_LEVEL,
    REG_ERR_POP,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    ErrKind,
    Status,
)


async def pop_all(env: XlateEnv) -> list[tuple[int, int]]:
    records = []
    while await env.regs.read(REG_ERR_LEVEL):
        records.append(tuple(await env.regs.read_many([REG_ERR_INFO, REG_ERR_BLOCK])))
        await env.regs.write(REG_ERR_POP, 1)
    return records


@xlate_test()
async def test_xlate_error_beats_with_several_waiters(dut):
    """SLVERR, DECERR, EXOKAY and RLAST low each answer every lookup waiting
    on the read BUS_ERROR, leave one record, and the next miss reads again."""
    env = await XlateEnv.create(dut, seed=31, budget=30000)
    params = env.params
    for block in range(64):
        env.map(2, block, 0x200 + block)
    await env.start({2: 64})
    await env.regs.write(REG_IRQ_ENABLE, IRQ_BUS_ERROR | IRQ_PROTOCOL)
    env.axi.config.latency = (20, 30)
    cases = (("slverr", ErrKind.SLVERR, IRQ_BUS_ERROR), ("decerr", ErrKind.DECERR, IRQ_BUS_ERROR),
             ("exokay", ErrKind.EXOKAY, IRQ_PROTOCOL), ("no_last", ErrKind.NO_LAST, IRQ_PROTOCOL))
    for index, (fault, kind, bit) in enumerate(cases):
        block = 8 * index + 2
        address = env.address_of(2, block)
        injection = env.axi.inject(fault, address)
        waiters = [env.lookup(port, 2, block + (port & 1), port) for port in range(params.num_ports)]
        waiters += [env.lookup(0, 2, block + 1, 1)]
        await env.settle()
        if not injection.used:
            env.fail(f"{fault}: no read of 0x{address:x} took the fault")
        first = env.axi.ar_log[-1][0] if env.axi.ar_log else 0
        erred = [t for t in waiters if t.lookup.from_read is not None and t.lookup.from_read.kind == kind]
        if any(t.status != Status.BUS_ERROR for t in erred) or not erred:
            env.fail(f"{fault}: the lookups waiting on the read were not all answered BUS_ERROR")
        if await env.regs.read(REG_IRQ_STATUS) & bit == 0:
            env.fail(f"{fault}: IRQ_STATUS bit {bit:#x} not set")
        if int(dut.o_irq.value) != 1:
            env.fail(f"{fault}: o_irq low with the error bit enabled")
        records = await pop_all(env)
        if len(records) != 1 or records[0][0] & 7 != kind or records[0][0] >> 16 & 0x3FF != 2 or records[0][1] != block & ~1:
            env.fail(f"{fault}: error log holds {[(hex(i), b) for i, b in records]}")
        await env.regs.write(REG_IRQ_STATUS, 0xF)

        retry = env.lookup(0, 2, block)
        await env.settle()
        if retry.status != Status.OK or reads_of(env, address, first + 1) != 1:
            env.fail(f"{fault}: the lookup after the error did not read the pair again")
    await env.finish()


@xlate_test()
async def test_xlate_bad_id_beat(dut):
    """A beat with an RID of no outstanding read is logged with SEQ and BLOCK
    zero and answers nothing, with reads outstanding and without."""
    env = await XlateEnv.create(dut, seed=32, budget=20000)
    params = env.params
    for block in range(32):
        env.map(3, block, 0x300 + block)
    await env.start({3: 32})
    await env.regs.write(REG_IRQ_ENABLE, IRQ_PROTOCOL)
    env.axi.inject("bad_id")
    await env.cycles(10)
    env.axi.config.latency = (30, 40)
    waiting = [env.lookup(port, 3, 2 * port) for port in range(params.num_ports)]
    await env.until(lambda: env.axi.outstanding() > 0, 50, "a read outstanding")
    env.axi.inject("bad_id")
    await env.settle()
    for ticket in waiting:
        if ticket.status != Status.OK:
            env.fail(f"{ticket.describe()} gave {ticket.status} after a stray beat")
    records = await pop_all(env)
    if len(records) != 2 or any(info & 7 != ErrKind.BAD_ID or info >> 16 or block for info, block in records):
        env.fail(f"the stray beats left {[(hex(i), b) for i, b in records]}")
    if not await env.regs.read(REG_IRQ_STATUS) & IRQ_PROTOCOL:
        env.fail("IRQ_STATUS.PROTOCOL not set by a stray beat")
    await env.finish()


@xlate_test()
async def test_xlate_error_log_overflow(dut):
    """Twelve stray beats: eight records, four dropped, and the counts agree
    with CNT_BUS_ERROR until the first pop."""
    env = await XlateEnv.create(dut, seed=33, budget=20000)
    await env.start({})
    await env.regs.write(REG_IRQ_ENABLE, IRQ_DROPPED)
    for _ in range(12):
        env.axi.inject("bad_id")
    await env.cycles(30)
    await env.check_log_identity()
    level, dropped, status = await env.regs.read_many([REG_ERR_LEVEL, REG_ERR_DROPPED, REG_IRQ_STATUS])
    if (level, dropped) != (8, 4) or not status & IRQ_DROPPED:
        env.fail(f"ERR_LEVEL {level}, ERR_DROPPED {dropped}, IRQ_STATUS 0x{status:x} after 12 records")
    await env.regs.write(REG_ERR_DROPPED, 0)
    await pop_all(env)
    await env.finish()


@xlate_test()
async def test_xlate_random_errors(dut):
    """Lookups under every fault at random rates, checked against the model."""
    env = await XlateEnv.create(dut, seed=34, budget=120000)
    rng = random.Random(34)
    fill_tables(env, (1, 2), 48, rng)
    await env.start({1: 48, 2: 40})
    config = env.axi.config
    config.slverr_rate, config.decerr_rate, config.exokay_rate, config.no_last_rate = 0.03, 0.03, 0.01, 0.02
    config.bad_id_rate = 0.002
    config.arready_probability = 0.7
    await random_traffic(env, TrafficMix(lookups=1500, sequences=(1, 2)), rng)
    await env.settle()
    config.slverr_rate = config.decerr_rate = config.exokay_rate = config.no_last_rate = config.bad_id_rate = 0.0
    await env.cycles(20)
    await env.finish()
