"""Bus and protocol errors on the translation unit's AXI port."""

from __future__ import annotations

import random

import cocotb

from test_xlate_inval import LevelTrace
from test_xlate_review import reads_of, release_beats
from tkv_xlate_config import current
from tkv_xlate_env import TrafficMix, XlateEnv, fill_tables, random_traffic, soak_length, xlate_test
from tkv_xlate_model import (
    ERR_DROPPED_MAX,
    ERR_LOG_DEPTH,
    IRQ_BUS_ERROR,
    IRQ_DROPPED,
    IRQ_MASK,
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


@xlate_test(seed=34)
async def test_xlate_random_errors(dut, seed):
    """Lookups under every fault at random rates, checked against the model."""
    lookups = 1500 * soak_length()
    env = await XlateEnv.create(dut, seed=seed, budget=80 * lookups)
    rng = random.Random(seed)
    fill_tables(env, (1, 2), 48, rng)
    await env.start({1: 48, 2: 40})
    config = env.axi.config
    config.slverr_rate, config.decerr_rate, config.exokay_rate, config.no_last_rate = 0.03, 0.03, 0.01, 0.02
    config.bad_id_rate = 0.002
    config.arready_probability = 0.7
    await random_traffic(env, TrafficMix(lookups=lookups, sequences=(1, 2)), rng)
    await env.settle()
    config.slverr_rate = config.decerr_rate = config.exokay_rate = config.no_last_rate = config.bad_id_rate = 0.0
    await env.cycles(20)
    faults = ("beat_slverr", "beat_decerr", "beat_exokay", "beat_no_last", "beat_bad_id", "bus_error")
    await env.finish(reach=dict.fromkeys(faults, 1))


async def run_random_errors(dut, seed: int) -> None:
    env = await XlateEnv.create(dut, seed=seed, budget=120000)
    rng = random.Random(seed)
    fill_tables(env, (1, 2), 48, rng)
    await env.start({1: 48, 2: 40})
    config = env.axi.config
    config.slverr_rate, config.decerr_rate, config.exokay_rate, config.no_last_rate = 0.03, 0.03, 0.01, 0.02
    config.bad_id_rate = 0.002
    config.arready_probability = 0.7
    await random_traffic(env, TrafficMix(lookups=1500, sequences=(1, 2)), rng)
    await env.settle()
    await env.finish()


# Seeds of the soak runs that read a pair a second time after a SEQ of
# another sequence wrapped its generation, which covers every pair. Each runs
# on the build that found it only, because another build draws other traffic
# from the seed.
if current().name == "xl_small":

    @xlate_test()
    async def test_xlate_second_read_after_wrap_errors_seed_1003(dut):
        """On xl_small at cycle 3760, a second read of pair 14 of sequence 2
        (0x2000070) while ARID 0 from AR edge 3754 is outstanding."""
        await run_random_errors(dut, 1003)


if current().name == "xl_mid":

    @xlate_test()
    async def test_xlate_second_read_after_wrap_errors_seed_1012(dut):
        """On xl_mid at cycle 1249, a second read of pair 11 of sequence 2
        (0x2000058) while ARID 0 from AR edge 1244 is outstanding."""
        await run_random_errors(dut, 1012)


async def fill_log(env: XlateEnv) -> None:
    """Stray beats until the log holds 8 records, then ERR_DROPPED cleared."""
    level = await env.regs.read(REG_ERR_LEVEL)
    for _ in range(ERR_LOG_DEPTH - level):
        env.axi.inject("bad_id")
    await env.cycles(ERR_LOG_DEPTH - level + 4)
    await env.regs.write(REG_ERR_DROPPED, 0)
    if await env.regs.read(REG_ERR_LEVEL) != ERR_LOG_DEPTH:
        env.fail("the error log did not fill with 8 stray beats")


async def beat_against_write(env: XlateEnv, address: int, data: int, delta: int) -> int:
    """A stray beat at edge r, and a write whose access cycle ends delta
    edges after the record's arrival at r+1. Returns r."""
    beat = env.cycle + 8
    write = cocotb.start_soon(env.regs.access(address, write=True, data=data, at=beat + 1 + delta))
    await env.until(lambda: env.cycle >= beat - 1, 20, "the cycle before the beat")
    env.axi.inject("bad_id")
    transfer = await write
    if transfer.error:
        env.fail(f"write of 0x{data:x} to 0x{address:03x} in cycle {transfer.cycle} returned PSLVERR")
    if env.axi.history[-1].cycle != beat:
        env.fail(f"the stray beat came at {env.axi.history[-1].cycle}, not {beat}")
    return beat


@xlate_test()
async def test_xlate_error_log_saturates(dut):
    """268 stray beats: 8 records, ERR_DROPPED stops at 255 while
    CNT_BUS_ERROR counts them all. ERR_DROPPED clears only with strobe bit 0,
    whatever the data, and ERR_POP moves on only with data bit 0 and strobe
    bit 0, and does nothing on an empty log."""
    env = await XlateEnv.create(dut, seed=35, budget=20000)
    regs = env.regs
    await env.start({})
    beats = ERR_LOG_DEPTH + ERR_DROPPED_MAX + 5
    for _ in range(beats):
        env.axi.inject("bad_id")
    await env.until(lambda: not env.axi.injections, beats + 20, "every stray beat sent")
    counters = await env.check_counters()
    level, dropped, status = await regs.read_many([REG_ERR_LEVEL, REG_ERR_DROPPED, REG_IRQ_STATUS])
    if (level, dropped, counters["bus_error"]) != (ERR_LOG_DEPTH, ERR_DROPPED_MAX, beats):
        env.fail(f"after {beats} stray beats ERR_LEVEL {level}, ERR_DROPPED {dropped} and CNT_BUS_ERROR {counters['bus_error']}")
    if status & (IRQ_PROTOCOL | IRQ_DROPPED) != IRQ_PROTOCOL | IRQ_DROPPED:
        env.fail(f"IRQ_STATUS 0x{status:x} after the log overflowed")

    await regs.write(REG_ERR_DROPPED, 0, strobe=0xE)
    if await regs.read(REG_ERR_DROPPED) != ERR_DROPPED_MAX:
        env.fail("a write to ERR_DROPPED without strobe bit 0 cleared it")
    await regs.write(REG_ERR_DROPPED, 0x1234_5678, strobe=0x1)
    if await regs.read(REG_ERR_DROPPED) != 0:
        env.fail("a write of nonzero data with strobe bit 0 did not clear ERR_DROPPED")
    env.axi.inject("bad_id")
    await env.cycles(4)
    if await regs.read(REG_ERR_DROPPED) != 1:
        env.fail("a record that found the log full after the clear was not counted")

    await regs.write(REG_ERR_POP, 0xFFFF_FFFE)
    await regs.write(REG_ERR_POP, 1, strobe=0xE)
    if await regs.read(REG_ERR_LEVEL) != ERR_LOG_DEPTH:
        env.fail("an ERR_POP write without data bit 0 or strobe bit 0 removed a record")
    records = await pop_all(env)
    if len(records) != ERR_LOG_DEPTH or any(info & 7 != ErrKind.BAD_ID or info >> 16 or block for info, block in records):
        env.fail(f"the full log held {[(hex(i), b) for i, b in records]}")
    transfer = await regs.access(REG_ERR_POP, write=True, data=1)
    info, block, level = await regs.read_many([REG_ERR_INFO, REG_ERR_BLOCK, REG_ERR_LEVEL])
    if transfer.error or (info, block, level) != (0, 0, 0):
        env.fail(f"a pop of the empty log gave PSLVERR {transfer.error}, then ERR_INFO 0x{info:x}, ERR_BLOCK 0x{block:x}, ERR_LEVEL {level}")
    await env.finish()


@xlate_test()
async def test_xlate_error_log_races(dut):
    """A record arriving at the edge of a pop, of an ERR_DROPPED clear and
    of an IRQ_STATUS clear, and one edge either side. The pop makes room
    first, a drop at the clear's edge is counted after it, and an event at
    the clear's edge wins. o_irq follows two edges after the beat and one
    edge after the clear."""
    env = await XlateEnv.create(dut, seed=36, budget=20000)
    regs = env.regs
    await env.start({})
    trace = LevelTrace(env, ("o_irq",))
    await regs.write(REG_IRQ_ENABLE, IRQ_PROTOCOL)

    # The first beat raises o_irq from the cycle that starts at r+2
    beat = env.cycle + 6
    await env.until(lambda: env.cycle >= beat - 1, 20, "the cycle before the beat")
    env.axi.inject("bad_id")
    await env.cycles(6)
    # Testbench cycle c ends at edge c, so the cycle that starts at edge e is e+1
    if (trace.at("o_irq", beat + 2), trace.at("o_irq", beat + 3)) != (0, 1):
        env.fail(f"o_irq was {trace.at('o_irq', beat + 2)} and {trace.at('o_irq', beat + 3)} in the cycles from edges r+1 and r+2 of a beat at {beat}")
    clear = await regs.write(REG_IRQ_STATUS, IRQ_MASK)
    await env.cycles(3)
    if (trace.at("o_irq", clear.cycle + 1), trace.at("o_irq", clear.cycle + 2)) != (1, 0):
        env.fail(f"o_irq was {trace.at('o_irq', clear.cycle + 1)} and {trace.at('o_irq', clear.cycle + 2)} around a clear ending at edge {clear.cycle}")

    for delta in (-1, 0, 1):
        await fill_log(env)
        await beat_against_write(env, REG_ERR_POP, 1, delta)
        level, dropped = await regs.read_many([REG_ERR_LEVEL, REG_ERR_DROPPED])
        expected = (ERR_LOG_DEPTH, 0) if delta <= 0 else (ERR_LOG_DEPTH - 1, 1)
        if (level, dropped) != expected:
            env.fail(f"pop {delta} edges from a record's arrival at a full log left ERR_LEVEL {level} and ERR_DROPPED {dropped}, not {expected}")

    for delta in (-1, 0, 1):
        await fill_log(env)
        env.axi.inject("bad_id")
        await env.cycles(4)
        await beat_against_write(env, REG_ERR_DROPPED, 0xFFFF_FFFF, delta)
        dropped = await regs.read(REG_ERR_DROPPED)
        expected = 1 if delta <= 0 else 0
        if dropped != expected:
            env.fail(f"ERR_DROPPED cleared {delta} edges from a drop reads {dropped}, not {expected}")

    # o_irq in the cycles that start at w+1 and w+2, for a clear ending at w
    irq_after_clear = {-1: (0, 1), 0: (1, 1), 1: (0, 0)}
    await pop_all(env)
    for delta in (-1, 0, 1):
        env.axi.inject("bad_id")
        await env.cycles(4)
        beat = await beat_against_write(env, REG_IRQ_STATUS, IRQ_MASK, delta)
        status = await regs.read(REG_IRQ_STATUS)
        expected = IRQ_PROTOCOL if delta <= 0 else 0
        if status & IRQ_PROTOCOL != expected:
            env.fail(f"IRQ_STATUS reads 0x{status:x} after a clear {delta} edges from a PROTOCOL event")
        clear_edge = beat + 1 + delta
        levels = (trace.at("o_irq", clear_edge + 2), trace.at("o_irq", clear_edge + 3))
        if levels != irq_after_clear[delta]:
            env.fail(f"o_irq was {levels} in the two cycles after a clear {delta} edges from a PROTOCOL event, not {irq_after_clear[delta]}")
        await pop_all(env)
        await regs.write(REG_IRQ_STATUS, IRQ_MASK)
    await env.finish()


@xlate_test()
async def test_xlate_freed_id_presented_again(dut):
    """Every MSHR holds a read whose beat is held back, and misses of other
    pairs wait unissued behind them. Each read is then let through alone,
    OKAY or with each fault, so the oldest unissued miss takes the freed
    MSHR and presents its ID again as early as the unit allows. The
    subordinate refuses an ID before the cycle that starts at r+1 after its
    beat at edge r, and every waiting lookup is judged by the model."""
    env = await XlateEnv.create(dut, seed=37, budget=12000)
    params = env.params
    axi = env.axi
    blocks = min(params.capacity_limit, 2 * (2 * params.num_mshr + 12))
    for block in range(blocks):
        env.map(4, block, 0x400 + block)
    await env.start({4: blocks})
    axi.hold_arready(1)
    axi.config.latency = (2, 2)
    axi.hold_beats = True
    pairs = iter(range(blocks // 2))
    port = 0

    def miss() -> None:
        nonlocal port
        env.lookup(port, 4, 2 * next(pairs))
        port = (port + 1) % params.num_ports

    for _ in range(params.num_mshr):
        miss()
    await env.until(lambda: axi.outstanding() == params.num_mshr, 300, "every MSHR outstanding")
    waiting = min(params.num_mshr, params.num_ports * params.rsp_depth - params.num_mshr)
    for _ in range(waiting):
        miss()
    await env.cycles(12)

    gaps = []
    for fault in (None, "slverr", "decerr", "no_last", "exokay", None):
        if axi.outstanding() != params.num_mshr:
            env.fail(f"{axi.outstanding()} reads outstanding before the {fault or 'OKAY'} beat, not every MSHR")
        read = min(axi.reads.values(), key=lambda pending: pending.ar_cycle)
        if fault is not None:
            axi.inject(fault, read.address)
        axi.pass_addresses = {read.address}
        beats = len(axi.history)
        await env.until(lambda: any(beat.read is read for beat in axi.history[beats:]), 20, "the chosen read's beat")
        axi.pass_addresses = set()
        beat = next(beat for beat in axi.history[beats:] if beat.read is read)

        await env.until(lambda: read.arid in axi.reads, 40, f"ARID {read.arid} presented again after its beat at {beat.cycle}")
        again = next(r for r in reversed(env.model.reads) if r.arid == read.arid)
        gaps.append(again.present_cycle - beat.cycle)
        miss()

    env.dut._log.info("IDs presented again %s cycles after their beats, the cycle that starts at r+1 being 2", gaps)
    release_beats(env)
    await env.settle()
    await env.check_log_identity()
    await pop_all(env)
    await env.regs.write(REG_IRQ_STATUS, IRQ_MASK)
    await env.finish()
