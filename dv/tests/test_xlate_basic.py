"""Registers, statuses and the hit and miss figures of the translation unit."""

from __future__ import annotations

import random

from tkv_xlate_env import AR_AFTER_ACCEPT, INV_DONE_BOUND, MISS_OVER_READ, XlateEnv, xlate_test
from tkv_xlate_model import (
    CTRL_RESET,
    ID_VALUE,
    IRQ_CMD_DONE,
    IRQ_MASK,
    IRQ_PROTOCOL,
    REG_CMD,
    REG_CNT_BUS_ERROR,
    REG_CNT_HIT,
    REG_CNT_LOOKUP,
    REG_CNT_MERGE,
    REG_CNT_MISS,
    REG_CTRL,
    REG_DIR_BASE_HI,
    REG_DIR_BASE_LO,
    REG_DIR_CAPACITY,
    REG_DIR_CTRL,
    REG_DIR_GEN,
    REG_DIR_INDEX,
    REG_ERR_BLOCK,
    REG_ERR_DROPPED,
    REG_ERR_INFO,
    REG_ERR_LEVEL,
    REG_ERR_POP,
    REG_ID,
    REG_INV_BLOCK,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PARAMS,
    REG_STATUS,
    REG_TLB_PARAMS,
    READ_ONLY,
    REGISTERS,
    STATUS_BUSY,
    STATUS_IDLE,
    STATUS_OUTSTANDING_MASK,
    STATUS_OUTSTANDING_SHIFT,
    CmdOp,
    InvKind,
    Status,
    command_word,
    entry_value,
    mask,
    set_index,
    write_entry_fields,
)


def spaced_gap(entries: int) -> int:
    """Idle cycles between lookups of one port so that each finds a free
    response entry at the edge after its acceptance. An entry comes back 6
    cycles after its pick."""
    return max(0, -(-6 // entries) - 1)


def distinct_set_pairs(env: XlateEnv, seq: int, count: int) -> list[int]:
    """Pairs of seq that fall in different sets, so they all stay cached."""
    pairs, sets = [], set()
    pair = 0
    while len(pairs) < count:
        index = set_index(env.params, seq, pair)
        if index not in sets:
            sets.add(index)
            pairs.append(pair)
        pair += 1
    return pairs


async def warm(env: XlateEnv, seq: int, pairs: list[int]) -> None:
    for pair in pairs:
        env.lookup(0, seq, 2 * pair)
    await env.settle()


class SetLru:
    """Pseudo-LRU state of one TLB set, as the interface states the policy."""

    def __init__(self, ways: int):
        self.ways = ways
        # Way not used last with two ways, and with four the pair not used
        # last and, for each pair, its way not used last
        self.root = 0
        self.within = [0, 0]
        self.held: list[int] = [-1] * ways

    def use(self, way: int) -> None:
        if self.ways == 2:
            self.root = 1 - way
        else:
            self.root = 1 - way // 2
            self.within[way // 2] = 1 - way % 2

    def victim(self) -> int:
        if self.ways == 2:
            return self.root
        return 2 * self.root + self.within[self.root]

    def lookup(self, pair: int) -> bool:
        """True for a hit. A miss fills the lowest invalid way, else the victim."""
        if pair in self.held:
            self.use(self.held.index(pair))
            return True
        way = self.held.index(-1) if -1 in self.held else self.victim()
        self.held[way] = pair
        self.use(way)
        return False


async def lru_step(env: XlateEnv, lru: SetLru, seq: int, pair: int, label: str) -> None:
    expect_hit = lru.lookup(pair)
    since = env.cycle
    ticket = env.lookup(0, seq, 2 * pair + 1)
    await env.settle()
    address = env.address_of(seq, 2 * pair)
    reads = sum(1 for cycle, _, seen in env.axi.ar_log if seen == address and cycle >= since)
    if ticket.status != Status.OK or ticket.page != 0x8000 + pair:
        env.fail(f"{label}: {ticket.describe()} gave {ticket.status} 0x{ticket.page:x}")
    if reads != (0 if expect_hit else 1):
        state = f"ways {lru.held}, root {lru.root}, pairs {lru.within}"
        env.fail(f"{label}: pair {pair} made {reads} reads where the policy gives a {'hit' if expect_hit else 'miss'} ({state})")


@xlate_test()
async def test_xlate_reset_values(dut):
    env = await XlateEnv.create(dut, seed=1, budget=4000)
    regs = env.regs
    params = env.params
    expected = {
        REG_ID: ID_VALUE,
        REG_PARAMS: params.params_reg(),
        REG_TLB_PARAMS: params.tlb_params_reg(),
        REG_CTRL: CTRL_RESET,
        REG_IRQ_STATUS: 0,
        REG_IRQ_ENABLE: 0,
        REG_DIR_INDEX: 0,
        REG_DIR_BASE_LO: 0,
        REG_DIR_BASE_HI: 0,
        REG_DIR_CAPACITY: 0,
        REG_DIR_CTRL: 0,
        REG_DIR_GEN: 0,
        REG_INV_BLOCK: 0,
        REG_CMD: 0,
        REG_CNT_LOOKUP: 0,
        REG_CNT_HIT: 0,
        REG_CNT_MISS: 0,
        REG_CNT_MERGE: 0,
        REG_CNT_BUS_ERROR: 0,
        REG_ERR_LEVEL: 0,
        REG_ERR_DROPPED: 0,
        REG_ERR_INFO: 0,
        REG_ERR_BLOCK: 0,
        REG_ERR_POP: 0,
    }
    for address, value in expected.items():
        seen = await regs.read(address)
        if seen != value:
            env.fail(f"register 0x{address:03x} reads 0x{seen:08x} after reset, the interface gives 0x{value:08x}")
    status = await regs.read(REG_STATUS)
    if status != STATUS_IDLE:
        env.fail(f"STATUS reads 0x{status:08x} after reset, not IDLE alone")
    if int(dut.o_irq.value) != 0:
        env.fail("o_irq is high after reset")
    await env.finish()


@xlate_test()
async def test_xlate_registers(dut):
    env = await XlateEnv.create(dut, seed=2, budget=6000)
    regs = env.regs
    params = env.params

    # Refused accesses change nothing
    for address in (REG_ID, REG_PARAMS, REG_STATUS, REG_DIR_GEN, REG_ERR_LEVEL, REG_ERR_INFO, 0x01C, 0x054, 0x074, 0xFFC, REG_CTRL + 1):
        transfer = await regs.access(address, write=True, data=0xFFFF_FFFF)
        if not transfer.error:
            env.fail(f"write to 0x{address:03x} returned no PSLVERR")
    for address in (0x01C, 0x058, 0x100, REG_CTRL + 2):
        transfer = await regs.access(address)
        if not transfer.error:
            env.fail(f"read of 0x{address:03x} returned no PSLVERR")
    transfer = await regs.access(REG_CMD, write=True, data=command_word(CmdOp.INVALIDATE, 3))
    if not transfer.error:
        env.fail("CMD with OP 3 and KIND 3 returned no PSLVERR")
    if await regs.read(REG_STATUS) & STATUS_BUSY:
        env.fail("the refused command set BUSY")

    # Field widths and byte strobes
    await regs.write(REG_DIR_BASE_LO, 0xFFFF_FFFF)
    await regs.write(REG_DIR_BASE_HI, 0xFFFF_FFFF)
    await regs.write(REG_DIR_CAPACITY, 0xFFFF_FFFF)
    await regs.write(REG_DIR_INDEX, 0xFFFF_FFFF)
    await regs.write(REG_INV_BLOCK, 0xFFFF_FFFF)
    await regs.write(REG_IRQ_ENABLE, 0xFFFF_FFFF)
    values = await regs.read_many([REG_DIR_BASE_LO, REG_DIR_BASE_HI, REG_DIR_CAPACITY, REG_DIR_INDEX, REG_INV_BLOCK, REG_IRQ_ENABLE])
    widths = [0xFFFF_FFC0, mask(params.addr_w - 32), mask(params.block_w + 1), mask(params.seq_w), mask(params.block_w), 0xF]
    for address, value, width in zip(
        (REG_DIR_BASE_LO, REG_DIR_BASE_HI, REG_DIR_CAPACITY, REG_DIR_INDEX, REG_INV_BLOCK, REG_IRQ_ENABLE), values, widths
    ):
        if value != width:
            env.fail(f"register 0x{address:03x} reads 0x{value:08x} after writing ones, the interface gives 0x{width:08x}")
    await regs.write(REG_IRQ_ENABLE, 0)
    await regs.write(REG_CTRL, 0x0000_0571, strobe=0x1)
    if await regs.read(REG_CTRL) != 0x71:
        env.fail("a CTRL write of byte 0 alone changed more than byte 0")
    await regs.write(REG_CTRL, 0x0000_0571, strobe=0x2)
    if await regs.read(REG_CTRL) != 0x571:
        env.fail("a CTRL write of byte 1 alone did not set ARPROT")
    await regs.write(REG_CTRL, CTRL_RESET)

    # A READ of an unwritten entry gives ENABLE 0 and generation 0
    await env.command(CmdOp.READ, seq=5)
    if await regs.read(REG_DIR_CTRL) != 0 or await regs.read(REG_DIR_GEN) != 0:
        env.fail("READ of an unwritten entry did not give ENABLE 0 and generation 0")

    # WRITE, then READ back with the generation
    base = env.base_of(5) | 0x40
    await env.write_directory(5, 77, base=base)
    await env.command(CmdOp.INVALIDATE, InvKind.SEQ, seq=5)
    for address in (REG_DIR_BASE_LO, REG_DIR_BASE_HI, REG_DIR_CAPACITY, REG_DIR_CTRL):
        await regs.write(address, 0)
    issued, _, first_idle = await env.command(CmdOp.READ, seq=5)
    if first_idle - issued > 6 + 2:
        env.fail(f"READ of cycle {issued} was done only by the STATUS read of cycle {first_idle}")
    lo, hi, capacity, enabled, gen = await regs.read_many([REG_DIR_BASE_LO, REG_DIR_BASE_HI, REG_DIR_CAPACITY, REG_DIR_CTRL, REG_DIR_GEN])
    if lo != base & 0xFFFF_FFC0 or hi != base >> 32 & mask(params.addr_w - 32) or capacity != 77 or enabled != 1 or gen != 2:
        env.fail(f"READ gave base 0x{hi:x}_{lo:08x}, capacity {capacity}, enable {enabled}, generation {gen}")
    await env.finish()


@xlate_test()
async def test_xlate_first_miss_and_hit(dut):
    env = await XlateEnv.create(dut, seed=3, budget=6000)
    env.map(1, 10, 0x12345)
    env.map(1, 11, 0x54321)
    await env.start({1: 64})
    first = env.lookup(0, 1, 10)
    await env.settle()
    second = env.lookup(0, 1, 11)
    await env.settle()
    if (first.status, first.page, second.status, second.page) != (Status.OK, 0x12345, Status.OK, 0x54321):
        env.fail(f"blocks 10 and 11 gave {first.status} 0x{first.page:x} and {second.status} 0x{second.page:x}")
    reads = [address for _, _, address in env.axi.ar_log]
    if reads != [env.address_of(1, 10)]:
        env.fail(f"the pair was read at {[hex(a) for a in reads]}, once at 0x{env.address_of(1, 10):x} expected")
    if not env.is_hit(second):
        env.fail("the second half of a cached pair was not answered from the TLB")
    await env.finish()


@xlate_test()
async def test_xlate_statuses(dut):
    env = await XlateEnv.create(dut, seed=4, budget=8000)
    params = env.params
    env.map(2, 0, 0x1)
    env.memory.write_entry(env.base_of(2), 1, entry_value(0x2, mapped=False))
    env.map(2, 9, 0xFFFFF)
    await env.write_directory(1, 20, enabled=False)
    await env.write_directory(2, 10)
    # CAPACITY above 2^BLOCK_W acts as 2^BLOCK_W
    await env.write_directory(3, mask(params.block_w + 1))
    env.map(3, mask(params.block_w), 0x777)
    await env.write_ctrl(True)
    cases = [
        (1, 0, Status.SEQ_OFF, 0),
        (2, 10, Status.RANGE, 0),
        (2, mask(params.block_w), Status.RANGE, 0),
        (2, 0, Status.OK, 0x1),
        (2, 1, Status.NOT_MAPPED, 0),
        (2, 9, Status.OK, 0xFFFFF),
        (3, mask(params.block_w), Status.OK, 0x777),
        (4, 0, Status.SEQ_OFF, 0),
    ]
    tickets = [env.lookup(index % params.num_ports, seq, block) for index, (seq, block, _, _) in enumerate(cases)]
    await env.settle()
    for ticket, (_, _, status, page) in zip(tickets, cases):
        if ticket.status != status or ticket.page != page:
            env.fail(f"{ticket.describe()} gave {ticket.status} 0x{ticket.page:x}, the interface gives {status.name} 0x{page:x}")
    directory_answers = [t for t, case in zip(tickets, cases) if case[2] in (Status.SEQ_OFF, Status.RANGE)]
    reads = {address for _, _, address in env.axi.ar_log}
    if any(env.address_of(t.seq, t.block) in reads for t in directory_answers if t.seq != 3):
        env.fail("a SEQ_OFF or RANGE lookup read the table")

    # An unmapped half is never cached, so each lookup of it reads again
    for block in (1, 4, 4):
        before = len(env.axi.ar_log)
        again = env.lookup(0, 2, block)
        await env.settle()
        if again.status != Status.NOT_MAPPED or len(env.axi.ar_log) != before + 1:
            env.fail(f"block {block} gave {again.status} with {len(env.axi.ar_log) - before} reads, NOT_MAPPED from one read expected")

    # Directory answers of a port alone have the hit latency
    gap = 0 if params.rsp_depth >= 6 else spaced_gap(params.rsp_depth)
    alone = [env.lookup(0, (1, 2, 4)[index % 3], 10 + index % 5, gap) for index in range(60)]
    await env.settle()
    env.measure_hits(alone, "directory answer latency")
    await env.finish()


@xlate_test()
async def test_xlate_hit_latency_one_port(dut):
    """One port alone sends cached pairs back to back. Every hit has the
    same latency of at most 6, and the port is accepted in every cycle."""
    env = await XlateEnv.create(dut, seed=5, budget=20000)
    params = env.params
    pairs = distinct_set_pairs(env, 1, min(16, params.tlb_sets))
    for pair in pairs:
        env.map(1, 2 * pair, pair)
        env.map(1, 2 * pair + 1, 0x100 + pair)
    await env.start({1: 2 * max(pairs) + 2})
    await warm(env, 1, pairs)
    reads = len(env.axi.ar_log)

    gap = 0 if params.rsp_depth >= 6 else spaced_gap(params.rsp_depth)
    rng = random.Random(5)
    tickets = [env.lookup(0, 1, 2 * rng.choice(pairs) + rng.randrange(2), gap) for _ in range(300)]
    await env.settle()
    if len(env.axi.ar_log) != reads:
        env.fail(f"{len(env.axi.ar_log) - reads} reads while every lookup should hit")
    latencies = env.measure_hits(tickets)
    if len(latencies) != len(tickets):
        env.fail(f"only {len(latencies)} of {len(tickets)} lookups were hits")
    if gap == 0:
        env.measure_throughput(tickets, "cycles without acceptance, one port")
    await env.finish()


@xlate_test()
async def test_xlate_throughput_all_ports(dut):
    env = await XlateEnv.create(dut, seed=6, budget=30000)
    params = env.params
    pairs = distinct_set_pairs(env, 1, min(32, params.tlb_sets))
    for pair in pairs:
        env.map(1, 2 * pair, pair)
        env.map(1, 2 * pair + 1, pair + 1)
    await env.start({1: 2 * max(pairs) + 2})
    await warm(env, 1, pairs)
    reads = len(env.axi.ar_log)
    rng = random.Random(6)
    tickets = [env.lookup(port, 1, 2 * rng.choice(pairs) + rng.randrange(2)) for _ in range(200) for port in range(params.num_ports)]
    await env.settle()
    if len(env.axi.ar_log) != reads:
        env.fail(f"{len(env.axi.ar_log) - reads} reads while every lookup should hit")
    env.measure_throughput(tickets, "cycles without acceptance, all ports")

    # The round robin serves every port in turn, so no port falls behind by
    # more than its FIFO and one turn of the others
    last = [max(t.accept_cycle for t in tickets if t.port == port) for port in range(params.num_ports)]
    if max(last) - min(last) > 2 * params.num_ports:
        env.fail(f"the last acceptances of the ports spread from cycle {min(last)} to {max(last)}")
    await env.finish()


@xlate_test()
async def test_xlate_table_wraps_address_space(dut):
    """A table that starts 64 bytes below 2^ADDR_W, so its pair addresses
    wrap to zero."""
    env = await XlateEnv.create(dut, seed=10, budget=8000)
    params = env.params
    base = (1 << params.addr_w) - 64
    for block in range(40):
        env.map(1, block, 0x7000 + block, base=base)
    await env.write_directory(1, 40, base=base)
    await env.write_ctrl(True)
    tickets = [env.lookup(block % params.num_ports, 1, block) for block in range(40)]
    await env.settle()
    for ticket in tickets:
        if ticket.page != 0x7000 + ticket.block:
            env.fail(f"{ticket.describe()} gave 0x{ticket.page:x}")
    addresses = {address for _, _, address in env.axi.ar_log}
    if 0x0 not in addresses or base + 0x38 not in addresses:
        env.fail("the reads did not run from the top of the address space across zero")
    await env.finish()


@xlate_test()
async def test_xlate_miss_latency(dut):
    """Cold pairs one at a time with ARREADY high, so each miss finds a free
    MSHR and no older read. The AR handshake is at a+5 and the response is
    valid at a+M+8."""
    env = await XlateEnv.create(dut, seed=7, budget=20000)
    env.axi.hold_arready(1)
    env.axi.config.latency = (1, 40)
    for block in range(0, 80):
        env.map(1, block, 0x4000 + block)
    await env.start({1: 80})
    tickets = []
    for pair in range(40):
        ticket = env.lookup(0, 1, 2 * pair + (pair & 1))
        await env.settle()
        tickets.append(ticket)
    extras = env.measure_misses(tickets)
    for ticket, extra in zip(tickets, extras):
        read = ticket.lookup.from_read
        if read.ar_edge != ticket.accept_cycle + AR_AFTER_ACCEPT:
            env.fail(f"{ticket.describe()} accepted at {ticket.accept_cycle} had its AR handshake at {read.ar_edge}")
        if extra != MISS_OVER_READ:
            env.fail(f"{ticket.describe()} was valid {extra} cycles beyond its read, the interface gives exactly {MISS_OVER_READ}")
    await env.finish()


@xlate_test()
async def test_xlate_hits_with_every_mshr_busy(dut):
    """NUM_MSHR cold misses keep every MSHR waiting for long reads, and hits
    on a port with free entries keep the hit latency."""
    env = await XlateEnv.create(dut, seed=8, budget=40000)
    params = env.params
    pairs = distinct_set_pairs(env, 1, min(8, params.tlb_sets // 2))
    for pair in pairs:
        env.map(1, 2 * pair, pair)
    for block in range(2 * params.num_mshr):
        env.map(2, block, 0x800 + block)
    await env.start({1: 2 * max(pairs) + 2, 2: 2 * params.num_mshr})
    await warm(env, 1, pairs)

    env.axi.config.latency = (400, 500)
    miss_ports = list(range(1, params.num_ports)) or [0]
    misses = [env.lookup(miss_ports[index % len(miss_ports)], 2, 2 * index) for index in range(params.num_mshr)]
    await env.until(lambda: env.axi.outstanding() == params.num_mshr, 200, "every MSHR outstanding")

    hit_port = 0
    entries = params.rsp_depth - sum(1 for t in misses if t.port == hit_port)
    gap = spaced_gap(entries)
    hits = [env.lookup(hit_port, 1, 2 * pairs[index % len(pairs)], gap) for index in range(60)]
    await env.until(lambda: all(t.taken_cycle is not None for t in hits), 2000, "the hits answered")
    if env.axi.outstanding() != params.num_mshr:
        env.fail("a read ended before the hits were answered, so they did not run with every MSHR busy")
    env.measure_hits(hits, "hit latency with every MSHR busy")
    await env.settle()
    await env.finish()


@xlate_test()
async def test_xlate_ar_attributes_follow_ctrl(dut):
    env = await XlateEnv.create(dut, seed=9, budget=10000)
    for block in range(64):
        env.map(1, block, block)
    await env.start({1: 64})
    rng = random.Random(9)
    for round_index in range(8):
        await env.write_ctrl(True, arcache=rng.randrange(16), arprot=rng.randrange(8))
        for port in range(env.params.num_ports):
            env.lookup(port, 1, rng.randrange(64), rng.randrange(3))
        await env.cycles(rng.randrange(1, 6))
    await env.settle()
    await env.finish()


@xlate_test()
async def test_xlate_counters_and_clears(dut):
    """Counters against the model at idle, then cleared at idle, where a
    write without strobe bit 0 clears nothing."""
    env = await XlateEnv.create(dut, seed=11, budget=20000)
    params = env.params
    rng = random.Random(11)
    for block in range(32):
        env.map(1, block, 0x100 + block)
    env.unmap(1, 31)
    await env.start({1: 30})
    for _ in range(120):
        env.lookup(rng.randrange(params.num_ports), 1, rng.randrange(34), rng.randrange(3))
    counters = await env.check_counters()
    if counters["lookup"] != 120:
        env.fail(f"CNT_LOOKUP reads {counters['lookup']} after 120 lookups")

    transfer = await env.regs.access(REG_CNT_LOOKUP, write=True, data=0, strobe=0x2)
    if transfer.error or await env.regs.read(REG_CNT_LOOKUP) != 120:
        env.fail("a counter write without strobe bit 0 changed CNT_LOOKUP")
    for address in (REG_CNT_LOOKUP, REG_CNT_HIT, REG_CNT_MISS, REG_CNT_MERGE, REG_CNT_BUS_ERROR):
        await env.regs.write(address, 0xFFFF_FFFF, strobe=0x1)
    if any(await env.regs.read_many([REG_CNT_LOOKUP, REG_CNT_HIT, REG_CNT_MISS, REG_CNT_MERGE, REG_CNT_BUS_ERROR])):
        env.fail("a counter did not clear")
    for _ in range(60):
        env.lookup(rng.randrange(params.num_ports), 1, rng.randrange(34))
    counters = await env.check_counters()
    if counters["lookup"] != 60:
        env.fail(f"CNT_LOOKUP reads {counters['lookup']} after a clear and 60 lookups")
    await env.finish()


@xlate_test()
async def test_xlate_cmd_done_interrupt(dut):
    env = await XlateEnv.create(dut, seed=12, budget=8000)
    await env.regs.write(REG_IRQ_ENABLE, 1 << 3)
    await env.command(CmdOp.INVALIDATE, InvKind.ALL)
    await env.cycles(3)
    if not await env.regs.read(REG_IRQ_STATUS) & (1 << 3) or int(dut.o_irq.value) != 1:
        env.fail("CMD_DONE did not set IRQ_STATUS and raise o_irq after the command")
    await env.regs.write(REG_IRQ_STATUS, 1 << 3)
    await env.cycles(3)
    if int(dut.o_irq.value) != 0:
        env.fail("o_irq stayed high after CMD_DONE was cleared")
    await env.command(CmdOp.READ, seq=0)
    await env.cycles(3)
    if not await env.regs.read(REG_IRQ_STATUS) & (1 << 3):
        env.fail("a READ command did not set CMD_DONE")
    await env.finish()


@xlate_test()
async def test_xlate_hit_latency_every_port(dut):
    """Every port sends hits in turn, one acceptance per cycle across the
    ports, so each lookup is picked at the edge after its acceptance and
    every hit has the same latency of at most 6."""
    env = await XlateEnv.create(dut, seed=13, budget=20000)
    params = env.params
    pairs = distinct_set_pairs(env, 1, min(16, params.tlb_sets))
    for pair in pairs:
        env.map(1, 2 * pair, 0x300 + pair)
        env.map(1, 2 * pair + 1, 0x400 + pair)
    await env.start({1: 2 * max(pairs) + 2})
    await warm(env, 1, pairs)
    reads = len(env.axi.ar_log)

    period = max(params.num_ports, spaced_gap(params.rsp_depth) + 1)
    rng = random.Random(13)
    tickets = []
    for port in range(params.num_ports):
        for index in range(40):
            gap = port if index == 0 else period - 1
            tickets.append(env.lookup(port, 1, 2 * rng.choice(pairs) + rng.randrange(2), gap))
    await env.settle()
    if len(env.axi.ar_log) != reads:
        env.fail(f"{len(env.axi.ar_log) - reads} reads while every lookup should hit")
    late = [t for t in tickets if t.accept_cycle != t.present_cycle]
    if late:
        env.fail(f"{late[0].describe()} presented at {late[0].present_cycle} was accepted at {late[0].accept_cycle}")
    accepts = [t.accept_cycle for t in tickets]
    if len(set(accepts)) != len(accepts):
        env.fail("two lookups were accepted in one cycle, so not every lookup could be picked at once")
    latencies = env.measure_hits(tickets, "hit latency, every port in turn")
    if len(latencies) != len(tickets):
        env.fail(f"only {len(latencies)} of {len(tickets)} lookups were hits")
    await env.finish()


@xlate_test()
async def test_xlate_hits_with_unissued_misses(dut):
    """Every MSHR holds a long read and more cold misses wait unissued
    behind them. Hits on a port with free entries keep the hit latency."""
    env = await XlateEnv.create(dut, seed=14, budget=40000)
    params = env.params
    pairs = distinct_set_pairs(env, 1, min(8, params.tlb_sets // 2))
    for pair in pairs:
        env.map(1, 2 * pair + 1, 0x900 + pair)
    unissued = 2 if params.num_ports > 1 else params.rsp_depth - params.num_mshr - 1
    cold = params.num_mshr + unissued
    for block in range(2 * cold):
        env.map(2, block, 0xA00 + block)
    await env.start({1: 2 * max(pairs) + 2, 2: 2 * cold})
    for pair in pairs:
        env.lookup(0, 1, 2 * pair + 1)
    await env.settle()

    env.axi.config.latency = (400, 500)
    miss_ports = list(range(1, params.num_ports)) or [0]
    misses = [env.lookup(miss_ports[index % len(miss_ports)], 2, 2 * index) for index in range(cold)]
    await env.until(lambda: all(t.accept_cycle is not None for t in misses), 200, "every cold miss accepted")
    await env.until(lambda: env.axi.outstanding() == params.num_mshr, 200, "every MSHR outstanding")

    entries = params.rsp_depth - sum(1 for t in misses if t.port == 0)
    hits = [env.lookup(0, 1, 2 * pairs[index % len(pairs)] + 1, spaced_gap(entries)) for index in range(40)]
    await env.until(lambda: all(t.taken_cycle is not None for t in hits), 2000, "the hits answered")
    if env.axi.outstanding() != params.num_mshr or len(env.axi.ar_log) != len(pairs) + params.num_mshr:
        env.fail("a read ended or an unissued miss was issued before the hits were answered")
    env.measure_hits(hits, "hit latency with misses unissued")
    await env.settle()
    if any(t.status != Status.OK for t in misses):
        env.fail("a cold miss was not answered OK")
    await env.finish()


@xlate_test()
async def test_xlate_register_access_types(dut):
    """Every RO register refuses writes and keeps its value, every address
    outside the map refuses reads and writes, IRQ_STATUS clears only the
    bits written with 1 in strobed bytes, and a CMD write without strobe
    bit 0 starts nothing."""
    env = await XlateEnv.create(dut, seed=15, budget=12000)
    regs = env.regs
    await env.start({})

    read_only = sorted(READ_ONLY)
    before = await regs.read_many(read_only)
    for address in read_only:
        transfer = await regs.access(address, write=True, data=0xFFFF_FFFF)
        if not transfer.error:
            env.fail(f"write to the RO register 0x{address:03x} returned no PSLVERR")
    after = await regs.read_many(read_only)
    for address, old, new in zip(read_only, before, after):
        if old != new:
            env.fail(f"RO register 0x{address:03x} read 0x{old:08x} before a refused write and 0x{new:08x} after it")

    # Every word address outside the map, and a few at the top of the space
    holes = [address for address in range(0, 0x100, 4) if address not in REGISTERS] + [0x100, 0x7FC, 0xFFC]
    for address in holes:
        read = await regs.access(address)
        write = await regs.access(address, write=True, data=0xA5A5_A5A5)
        if not read.error or not write.error:
            env.fail(f"address 0x{address:03x} outside the map gave PSLVERR {read.error} on a read and {write.error} on a write")

    # W1C with strobes, with CMD_DONE and PROTOCOL both set
    await env.command(CmdOp.READ, seq=1)
    env.axi.inject("bad_id")
    await env.cycles(4)
    both = IRQ_CMD_DONE | IRQ_PROTOCOL
    if await regs.read(REG_IRQ_STATUS) != both:
        env.fail("a READ command and a stray beat did not set CMD_DONE and PROTOCOL alone")
    await regs.write(REG_IRQ_STATUS, 0)
    await regs.write(REG_IRQ_STATUS, IRQ_MASK, strobe=0xE)
    if await regs.read(REG_IRQ_STATUS) != both:
        env.fail("a write of zeros, or of ones without byte 0, cleared an IRQ_STATUS bit")
    await regs.write(REG_IRQ_STATUS, IRQ_PROTOCOL, strobe=0x1)
    if await regs.read(REG_IRQ_STATUS) != IRQ_CMD_DONE:
        env.fail("a write of the PROTOCOL bit did not clear it alone")
    await regs.write(REG_IRQ_STATUS, IRQ_MASK)

    # A WRITE command without strobe bit 0
    await regs.write(REG_DIR_INDEX, 3)
    for address, value in write_entry_fields(env.params, env.base_of(3), 9, True):
        await regs.write(address, value)
    transfer = await regs.write(REG_CMD, command_word(CmdOp.WRITE), strobe=0xE)
    status, irq = await regs.read_many([REG_STATUS, REG_IRQ_STATUS])
    if status & STATUS_BUSY or irq & IRQ_CMD_DONE:
        env.fail(f"a CMD write of cycle {transfer.cycle} without strobe bit 0 set BUSY or CMD_DONE")
    await env.command(CmdOp.READ, seq=3)
    if await regs.read(REG_DIR_CTRL) != 0:
        env.fail("a CMD write without strobe bit 0 wrote the directory entry")
    await env.finish()


@xlate_test()
async def test_xlate_busy_guard_during_command(dut):
    """An INVALIDATE command waits for a response that the consumer holds.
    While it does, BUSY reads 1, CMD_DONE stays clear, every guarded write
    returns PSLVERR and the channel accepts nothing. Once the response is
    taken the command is done within 4 cycles."""
    env = await XlateEnv.create(dut, seed=16, budget=12000)
    regs = env.regs
    env.map(1, 0, 0x11)
    await env.start({1: 8})
    await regs.write(REG_DIR_INDEX, 1)
    await regs.write(REG_INV_BLOCK, 2)
    await regs.write(REG_IRQ_STATUS, IRQ_MASK)

    env.stall(0)
    held = env.lookup(0, 1, 0)
    await env.until(lambda: held.shown_cycle is not None, 200, "the held response shown")
    issued = await regs.write(REG_CMD, command_word(CmdOp.INVALIDATE, InvKind.ALL))
    channel = env.invalidate(InvKind.PAIR, 1, 0)
    guarded = [
        (REG_CMD, command_word(CmdOp.READ)),
        (REG_DIR_INDEX, 3),
        (REG_DIR_BASE_LO, 0x4000),
        (REG_DIR_BASE_HI, 1),
        (REG_DIR_CAPACITY, 5),
        (REG_DIR_CTRL, 0),
        (REG_INV_BLOCK, 7),
    ]
    for address, data in guarded:
        transfer = await regs.access(address, write=True, data=data)
        if not transfer.error:
            env.fail(f"write of 0x{data:x} to 0x{address:03x} while the command waited returned no PSLVERR")
    status, irq = await regs.read_many([REG_STATUS, REG_IRQ_STATUS])
    if not status & STATUS_BUSY or irq & IRQ_CMD_DONE:
        env.fail(f"STATUS 0x{status:x} and IRQ_STATUS 0x{irq:x} while the command waited for the held response")
    if channel.accept_cycle is not None:
        env.fail(f"the channel accepted an invalidation at {channel.accept_cycle} while a command was in progress")
    if await regs.read(REG_DIR_INDEX) != 1 or await regs.read(REG_INV_BLOCK) != 2:
        env.fail("a refused write changed DIR_INDEX or INV_BLOCK")

    env.stall(0, False)
    last_busy, _ = await env.wait_command(issued.cycle)
    if last_busy > max(issued.cycle, held.taken_cycle) + INV_DONE_BOUND:
        env.fail(f"BUSY read 1 in cycle {last_busy}, the held response was taken at {held.taken_cycle}")
    await env.wait_inv(channel)
    if not await regs.read(REG_IRQ_STATUS) & IRQ_CMD_DONE:
        env.fail("CMD_DONE not set after the command was done")
    await env.finish()


@xlate_test()
async def test_xlate_idle_status(dut):
    """STATUS.IDLE reads 0 while lookups wait in their FIFOs with
    CTRL.ENABLE at 0, and while a read is outstanding, and reads 1 with a
    completed response that the consumer has not taken."""
    env = await XlateEnv.create(dut, seed=17, budget=12000)
    regs = env.regs
    for block in range(8):
        env.map(2, block, 0x2200 + block)
    await env.start({2: 8}, enable=False)
    held = [env.lookup(0, 2, 0), env.lookup(0, 2, 1)]
    await env.until(lambda: all(t.accept_cycle is not None for t in held), 50, "the lookups in the FIFO")
    await env.cycles(10)
    if await regs.read(REG_STATUS) & STATUS_IDLE:
        env.fail("STATUS.IDLE reads 1 with two lookups in a FIFO")

    env.axi.config.latency = (60, 60)
    await env.write_ctrl(True)
    await env.until(lambda: env.axi.outstanding() == 1, 50, "the read outstanding")
    # OUTSTANDING is sampled in the cycle before the setup cycle
    await env.cycles(2)
    status = await regs.read(REG_STATUS)
    if status & STATUS_IDLE or status >> STATUS_OUTSTANDING_SHIFT & STATUS_OUTSTANDING_MASK != 1:
        env.fail(f"STATUS reads 0x{status:x} with one read outstanding")
    await env.settle()
    await env.wait_idle()

    env.stall(0)
    kept = env.lookup(0, 2, 0)
    await env.until(lambda: kept.shown_cycle is not None, 50, "the response shown")
    await env.wait_idle()
    if kept.taken_cycle is not None:
        env.fail("the stalled consumer took its response")
    env.stall(0, False)
    await env.finish()


@xlate_test()
async def test_xlate_pseudo_lru_victims(dut):
    """TLB_WAYS + 2 pairs of one set, looked up one at a time with a hit
    between the fills, evict the ways that the pseudo-LRU policy names, in
    both halves of the four-way tree. Every later lookup hits or reads again
    as a model of the set predicts."""
    env = await XlateEnv.create(dut, seed=18, budget=12000)
    params = env.params
    seq = 5 & mask(params.seq_w)
    pairs = [3 + params.tlb_sets * index for index in range(params.tlb_ways + 2)]
    if len({set_index(params, seq, pair) for pair in pairs}) != 1:
        env.fail(f"pairs {pairs} of sequence {seq} do not share one set")
    for pair in pairs:
        env.map(seq, 2 * pair, 0x4000 + pair)
        env.map(seq, 2 * pair + 1, 0x8000 + pair)
    await env.start({seq: 2 * pairs[-1] + 2})

    # Fill every way, hit the first, then two misses that evict
    lru = SetLru(params.tlb_ways)
    script = pairs[: params.tlb_ways] + [pairs[0]] + pairs[params.tlb_ways :]
    for step, pair in enumerate(script):
        await lru_step(env, lru, seq, pair, f"step {step}")

    # Survivors first, so that no probe evicts one before it is looked up
    survivors = [pair for pair in pairs if pair in lru.held]
    evicted = [pair for pair in pairs if pair not in lru.held]
    for pair in survivors + evicted:
        await lru_step(env, lru, seq, pair, "probe")
    await env.finish()


@xlate_test()
async def test_xlate_register_strobes(dut):
    """Every RW register that holds fields, written under each of the 16
    strobe patterns, changes only its strobed bytes. A DIR_CTRL write
    without byte 0 leaves ENABLE alone, so the WRITE command after it keeps
    the sequence disabled."""
    env = await XlateEnv.create(dut, seed=19, budget=20000)
    params = env.params
    regs = env.regs
    rng = random.Random(19)
    fields = {
        REG_CTRL: 0x7F1,
        REG_IRQ_ENABLE: IRQ_MASK,
        REG_DIR_INDEX: mask(params.seq_w),
        REG_DIR_BASE_LO: 0xFFFF_FFC0,
        REG_DIR_BASE_HI: mask(params.addr_w - 32),
        REG_DIR_CAPACITY: mask(params.block_w + 1),
        REG_DIR_CTRL: 1,
        REG_INV_BLOCK: mask(params.block_w),
    }
    for address, field in fields.items():
        value = await regs.read(address)
        for strobe in range(16):
            # Every field bit flips, so a byte written without its strobe shows
            data = (value ^ field) & field | rng.getrandbits(32) & ~field
            await regs.write(address, data, strobe=strobe)
            byte_mask = sum(0xFF << 8 * byte for byte in range(4) if strobe >> byte & 1)
            value = (value & ~byte_mask | data & byte_mask) & field
            seen = await regs.read(address)
            if seen != value:
                env.fail(f"register 0x{address:03x} reads 0x{seen:08x} after a write of 0x{data:08x} with strobe 0x{strobe:x}, not 0x{value:08x}")
    await regs.write(REG_IRQ_ENABLE, 0)
    await env.write_ctrl(True)

    # DIR_CTRL without byte 0, then with it
    seq = 6 & mask(params.seq_w)
    env.map(seq, 4, 0x1234)
    for strobe, status in ((0xE, Status.SEQ_OFF), (0x1, Status.OK)):
        await regs.write(REG_DIR_INDEX, seq)
        for address, value in write_entry_fields(params, env.base_of(seq), 16, False):
            await regs.write(address, value)
        await regs.write(REG_DIR_CTRL, 1, strobe=strobe)
        await env.command(CmdOp.WRITE)
        ticket = env.lookup(0, seq, 4)
        await env.settle()
        if ticket.status != status:
            env.fail(f"after a DIR_CTRL write of 1 with strobe 0x{strobe:x} and a WRITE, {ticket.describe()} gave {ticket.status}, not {status}")
    await env.finish()
