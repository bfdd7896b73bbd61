"""Unit test of the register block against the register table of the interface."""

from __future__ import annotations

import os
import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

REPO = Path(__file__).resolve().parents[3]

# ID fields, the block code above the major and minor version
ID_BLOCK, VERSION_MAJOR, VERSION_MINOR = 0x544B, 0, 9
ID_VALUE = ID_BLOCK << 16 | VERSION_MAJOR << 8 | VERSION_MINOR
FREE_W = 21
REQ_PAGE_W = 32

# Addresses
ID, PARAMS, STATUS, CTRL = 0x000, 0x004, 0x008, 0x00C
IRQ_STATUS, IRQ_ENABLE, WMARK_STATUS = 0x010, 0x014, 0x018
ERR_LEVEL, ERR_DROPPED, ERR_INFO, ERR_PAGE, ERR_POP = 0x020, 0x024, 0x028, 0x02C, 0x030
RSV_BASE, RSV_COUNT, FREE, WMARK, AVAIL = 0x040, 0x060, 0x100, 0x140, 0x180

IRQ_ERROR, IRQ_DROPPED, IRQ_LOW_WATER, IRQ_INIT_DONE = 1, 2, 4, 8

LOG_DEPTH = 8
DROP_MAX = 255
LAG_BOUND = 8


class Config:
    def __init__(self) -> None:
        self.num_pages = int(os.environ["TKV_NUM_PAGES"])
        self.max_order = int(os.environ["TKV_MAX_ORDER"])
        self.num_streams = int(os.environ["TKV_NUM_STREAMS"])
        self.rsp_slots = int(os.environ["TKV_RSP_SLOTS"])
        self.num_rsv = int(os.environ["TKV_NUM_RSV"])
        self.pool_log2 = self.num_pages.bit_length() - 1
        self.avail_w = self.pool_log2 + 1
        # Reset values built into the harness
        self.rsv_base_reset = [0x1000 * i + 3 * i + 1 for i in range(self.num_rsv)]
        self.rsv_count_reset = [7 * i + 2 for i in range(self.num_rsv)]

    def register_table(self) -> dict[int, str]:
        """Every mapped address and its access, from the interface's table."""
        table = {
            ID: "RO", PARAMS: "RO", STATUS: "RO", CTRL: "RW", IRQ_STATUS: "W1C", IRQ_ENABLE: "RW",
            WMARK_STATUS: "RO", ERR_LEVEL: "RO", ERR_DROPPED: "RW", ERR_INFO: "RO", ERR_PAGE: "RO",
            ERR_POP: "RW",
        }
        for i in range(self.num_rsv):
            table[RSV_BASE + 4 * i] = "RW"
            table[RSV_COUNT + 4 * i] = "RW"
        for m in range(self.max_order):
            table[FREE + 4 * m] = "RO"
            table[WMARK + 4 * m] = "RW"
            table[AVAIL + 4 * m] = "RO"
        return table

    def params_value(self) -> int:
        return (self.pool_log2 | (self.max_order << 8) | ((self.num_streams - 1) << 12)
                | (self.num_rsv << 16) | (self.rsp_slots << 20))


def avail_model(counts: list[int], max_order: int) -> list[int]:
    return [sum(counts[j] << (j - m) for j in range(m, max_order)) for m in range(max_order)]


def random_counts(rng: random.Random, cfg: Config) -> list[int]:
    """Free counts whose pages fit the pool, as any real pool state does."""
    budget = cfg.num_pages
    counts = [0] * cfg.max_order
    for order in rng.sample(range(cfg.max_order), cfg.max_order):
        most = budget >> order
        pick = rng.choice([0, most, rng.randrange(most + 1), min(most, rng.randrange(40))])
        counts[order] = pick
        budget -= pick << order
    return counts


def err_word(status: int, stream: int, tag: int, order: int, page: int) -> int:
    """One err_rec_t: valid, status, stream, tag, order, page from the top bit down."""
    return (1 << 58) | (status << 55) | (stream << 52) | (tag << 36) | (order << 32) | page


def info_value(record: tuple[int, int, int, int, int]) -> int:
    status, stream, tag, order, _ = record
    return status | (stream << 4) | (order << 8) | (tag << 16)


class Bench:
    def __init__(self, dut, seed: int):
        self.dut = dut
        self.cfg = Config()
        self.rng = random.Random(seed)
        self.counts = [0] * self.cfg.max_order

    async def start(self) -> None:
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0
        dut.i_paddr.value = 0
        dut.i_pwdata.value = 0
        dut.i_pstrb.value = 0
        dut.i_pprot.value = 0
        dut.i_free_count.value = 0
        dut.i_init_done.value = 0
        dut.i_idle.value = 1
        dut.i_decode_err.value = 0
        dut.i_check_err.value = 0
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await self.cycles(3)
        dut.i_init_done.value = 1
        await self.cycles(2)

    async def cycles(self, count: int) -> None:
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    def set_counts(self, counts: list[int]) -> None:
        self.counts = list(counts)
        word = 0
        for order, count in enumerate(counts):
            word |= count << (FREE_W * order)
        self.dut.i_free_count.value = word

    async def access(self, address: int, write: bool, data: int = 0, strobe: int = 0xF,
                     in_access=None, after_access=None) -> tuple[int, int]:
        """One APB transfer, started at a falling edge. in_access runs at the
        falling edge that opens the access cycle, at whose end a write lands, and
        after_access at the next one."""
        dut = self.dut
        dut.i_psel.value = 1
        dut.i_penable.value = 0
        dut.i_pwrite.value = int(write)
        dut.i_paddr.value = address
        dut.i_pwdata.value = data
        dut.i_pstrb.value = strobe if write else 0
        dut.i_pprot.value = self.rng.randrange(8)
        await FallingEdge(dut.i_clk)
        dut.i_penable.value = 1
        if in_access is not None:
            in_access()
        await ReadOnly()
        assert int(dut.o_pready.value) == 1, f"o_pready low in the access cycle of 0x{address:03x}"
        value = int(dut.o_prdata.value)
        error = int(dut.o_pslverr.value)
        reinit = int(dut.o_reinit.value)
        await FallingEdge(dut.i_clk)
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0
        if after_access is not None:
            after_access()
        self.last_reinit = reinit
        await ReadOnly()
        assert int(dut.o_pready.value) == 0, "o_pready high outside an access cycle"
        assert int(dut.o_reinit.value) == 0, "o_reinit high outside an access cycle"
        await FallingEdge(dut.i_clk)
        return value, error

    async def read(self, address: int) -> int:
        value, error = await self.access(address, write=False)
        assert not error, f"read of 0x{address:03x} returned PSLVERR"
        return value

    async def write(self, address: int, data: int, strobe: int = 0xF, in_access=None, after_access=None) -> None:
        _, error = await self.access(address, write=True, data=data, strobe=strobe, in_access=in_access,
                                     after_access=after_access)
        assert not error, f"write of 0x{address:03x} returned PSLVERR"

    def present_errors(self, check=None, decode=None) -> None:
        self.dut.i_check_err.value = err_word(*check) if check else 0
        self.dut.i_decode_err.value = err_word(*decode) if decode else 0

    async def pulse_errors(self, check=None, decode=None) -> None:
        self.present_errors(check, decode)
        await FallingEdge(self.dut.i_clk)
        self.present_errors()

    def random_record(self, status: int | None = None) -> tuple[int, int, int, int, int]:
        rng = self.rng
        code = status if status is not None else rng.choice([2, 3, 4, 5, 6])
        return (code, rng.randrange(self.cfg.num_streams), rng.randrange(1 << 16), rng.randrange(16),
                rng.randrange(1 << 32))


@cocotb.test()
async def test_register_map(dut):
    """Every word of the address space, reads and writes, reset values."""
    bench = Bench(dut, seed=3)
    await bench.start()
    cfg = bench.cfg
    table = cfg.register_table()
    bench.set_counts([0] * cfg.max_order)

    resets = {ID: ID_VALUE, PARAMS: cfg.params_value(), STATUS: 0b10, CTRL: 0,
              IRQ_STATUS: IRQ_INIT_DONE, IRQ_ENABLE: 0, WMARK_STATUS: 0, ERR_LEVEL: 0,
              ERR_DROPPED: 0, ERR_INFO: 0, ERR_PAGE: 0, ERR_POP: 0}
    for i in range(cfg.num_rsv):
        resets[RSV_BASE + 4 * i] = cfg.rsv_base_reset[i]
        resets[RSV_COUNT + 4 * i] = cfg.rsv_count_reset[i]
    for m in range(cfg.max_order):
        resets[FREE + 4 * m] = 0
        resets[WMARK + 4 * m] = 0
        resets[AVAIL + 4 * m] = 0

    for address in range(0, 0x1000, 4):
        value, error = await bench.access(address, write=False)
        if address in table:
            assert not error, f"read of mapped 0x{address:03x} returned PSLVERR"
            assert value == resets[address], f"0x{address:03x} reads 0x{value:x}, expected 0x{resets[address]:x}"
        else:
            assert error, f"read of unmapped 0x{address:03x} did not return PSLVERR"
            assert value == 0, f"erroring read of 0x{address:03x} returned data 0x{value:x}"

    # Misaligned addresses fail whatever the register
    for address in [ID + 1, CTRL + 2, IRQ_ENABLE + 3, RSV_BASE + 1, WMARK + 2, 0xFFF]:
        for write in (False, True):
            _, error = await bench.access(address, write=write, data=0xFFFF_FFFF)
            assert error, f"misaligned {'write' if write else 'read'} of 0x{address:03x} did not fail"

    # Writes to RO and unmapped registers fail and change nothing
    for address in range(0, 0x1000, 4):
        if table.get(address, "RO") == "RO":
            _, error = await bench.access(address, write=True, data=0xFFFF_FFFF)
            assert error, f"write of 0x{address:03x} ({table.get(address, 'unmapped')}) did not fail"
    assert int(dut.o_reinit.value) == 0
    for address, value in resets.items():
        if address in (IRQ_STATUS, STATUS):
            continue
        seen = await bench.read(address)
        assert seen == value, f"0x{address:03x} reads 0x{seen:x} after refused writes, expected 0x{value:x}"

    # FREE_m follows the counts directly
    counts = random_counts(bench.rng, cfg)
    bench.set_counts(counts)
    for m in range(cfg.max_order):
        assert await bench.read(FREE + 4 * m) == counts[m], f"FREE_{m}"

    # STATUS follows init done and idle
    for done, idle in [(0, 0), (0, 1), (1, 0), (1, 1)]:
        dut.i_init_done.value = done
        dut.i_idle.value = idle
        assert await bench.read(STATUS) == ((1 - done) | (idle << 1)), f"STATUS at done {done} idle {idle}"


@cocotb.test()
async def test_byte_strobes(dut):
    """Read-write registers take exactly the bytes whose strobe is set."""
    bench = Bench(dut, seed=5)
    await bench.start()
    cfg = bench.cfg
    rng = bench.rng
    width_masks = {IRQ_ENABLE: 0xF}
    values = {IRQ_ENABLE: 0}
    for i in range(cfg.num_rsv):
        width_masks[RSV_BASE + 4 * i] = 0xFFFF_FFFF
        width_masks[RSV_COUNT + 4 * i] = 0xFFFF_FFFF
        values[RSV_BASE + 4 * i] = cfg.rsv_base_reset[i]
        values[RSV_COUNT + 4 * i] = cfg.rsv_count_reset[i]
    for m in range(cfg.max_order):
        width_masks[WMARK + 4 * m] = (1 << cfg.avail_w) - 1
        values[WMARK + 4 * m] = 0

    addresses = list(values)
    for _ in range(6 * len(addresses)):
        address = rng.choice(addresses)
        data = rng.randrange(1 << 32)
        strobe = rng.randrange(16)
        await bench.write(address, data, strobe)
        byte_mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        values[address] = ((values[address] & ~byte_mask) | (data & byte_mask)) & width_masks[address]
        check = rng.choice(addresses)
        seen = await bench.read(check)
        assert seen == values[check], f"0x{check:03x} reads 0x{seen:x}, expected 0x{values[check]:x}"

    for address in addresses:
        assert await bench.read(address) == values[address], f"0x{address:03x}"
    base = int(dut.o_rsv_base.value)
    count = int(dut.o_rsv_count.value)
    for i in range(cfg.num_rsv):
        assert (base >> (32 * i)) & 0xFFFF_FFFF == values[RSV_BASE + 4 * i], f"o_rsv_base of range {i}"
        assert (count >> (32 * i)) & 0xFFFF_FFFF == values[RSV_COUNT + 4 * i], f"o_rsv_count of range {i}"


@cocotb.test()
async def test_watermark(dut):
    """AVAIL_m against the sum over larger orders, its lag, and the threshold compare."""
    bench = Bench(dut, seed=7)
    await bench.start()
    cfg = bench.cfg
    rng = bench.rng
    expected_lag = (cfg.max_order - 1).bit_length()

    # Lag: a read whose setup cycle starts k cycles after a count change
    lags = []
    for trial in range(4):
        before = random_counts(rng, cfg)
        bench.set_counts(before)
        await bench.cycles(LAG_BOUND + 2)
        after = list(before)
        while avail_model(after, cfg.max_order)[0] == avail_model(before, cfg.max_order)[0]:
            after = random_counts(rng, cfg)
        old = avail_model(before, cfg.max_order)[0]
        new = avail_model(after, cfg.max_order)[0]
        lag = None
        for delay in range(LAG_BOUND + 2):
            bench.set_counts(before)
            await bench.cycles(LAG_BOUND + 2)
            bench.set_counts(after)
            await bench.cycles(delay)
            seen = await bench.read(AVAIL)
            assert seen in (old, new), f"AVAIL_0 reads {seen}, neither {old} nor {new}"
            if seen == new and lag is None:
                lag = delay
            if lag is not None:
                assert seen == new, f"AVAIL_0 went back to the old value at delay {delay}"
        assert lag is not None and lag <= LAG_BOUND, f"AVAIL_0 lag {lag} beyond {LAG_BOUND} cycles"
        lags.append(lag)
    assert set(lags) == {expected_lag}, f"lags {lags}, the documented lag is {expected_lag}"
    dut._log.info("AVAIL lag %d cycles at MAX_ORDER %d", lags[0], cfg.max_order)

    # Values, including the whole pool at the top order and one free page
    vectors = [[0] * (cfg.max_order - 1) + [cfg.num_pages >> (cfg.max_order - 1)],
               [cfg.num_pages] + [0] * (cfg.max_order - 1),
               [1] + [0] * (cfg.max_order - 1)]
    vectors += [random_counts(rng, cfg) for _ in range(12)]
    for counts in vectors:
        bench.set_counts(counts)
        await bench.cycles(LAG_BOUND)
        want = avail_model(counts, cfg.max_order)
        for m in range(cfg.max_order):
            seen = await bench.read(AVAIL + 4 * m)
            assert seen == want[m], f"AVAIL_{m} reads {seen}, expected {want[m]} for counts {counts}"

        # Thresholds around the value, at 0, and above NUM_PAGES >> m
        top = (1 << cfg.avail_w) - 1
        thresholds = []
        for m in range(cfg.max_order):
            thresholds.append(rng.choice([0, max(want[m] - 1, 0), want[m], want[m] + 1,
                                          (cfg.num_pages >> m) + 1, top]))
        for m, threshold in enumerate(thresholds):
            await bench.write(WMARK + 4 * m, threshold)
        low = sum(1 << m for m in range(cfg.max_order) if want[m] < thresholds[m])
        await bench.write(IRQ_STATUS, 0xF)
        seen = await bench.read(WMARK_STATUS)
        assert seen == low, f"WMARK_STATUS 0x{seen:x}, expected 0x{low:x}, avail {want}, thresholds {thresholds}"
        irq = await bench.read(IRQ_STATUS)
        assert bool(irq & IRQ_LOW_WATER) == bool(low), f"LOW_WATER is {irq >> 2 & 1} with WMARK_STATUS 0x{low:x}"
    for m in range(cfg.max_order):
        await bench.write(WMARK + 4 * m, 0)


@cocotb.test()
async def test_error_log(dut):
    """Record order, fields, drops, saturation, pops and clears."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = bench.rng
    log: deque = deque()
    dropped = 0

    async def check_head() -> None:
        level = await bench.read(ERR_LEVEL)
        assert level == len(log), f"ERR_LEVEL {level}, expected {len(log)}"
        info = await bench.read(ERR_INFO)
        page = await bench.read(ERR_PAGE)
        want_info = info_value(log[0]) if log else 0
        want_page = log[0][4] if log else 0
        assert info == want_info, f"ERR_INFO 0x{info:08x}, expected 0x{want_info:08x}"
        assert page == want_page, f"ERR_PAGE 0x{page:08x}, expected 0x{want_page:08x}"
        assert await bench.read(ERR_DROPPED) == dropped, "ERR_DROPPED"

    def arrive(check, decode) -> None:
        nonlocal dropped
        for record in (check, decode):
            if record is None:
                continue
            if len(log) < LOG_DEPTH:
                log.append(record)
            else:
                dropped = min(dropped + 1, DROP_MAX)

    await bench.write(IRQ_STATUS, 0xF)
    await check_head()

    # One decode error, then both kinds in one cycle
    first = bench.random_record(2)
    await bench.pulse_errors(decode=first)
    arrive(None, first)
    assert await bench.read(IRQ_STATUS) & (IRQ_ERROR | IRQ_DROPPED) == IRQ_ERROR
    await check_head()
    check, decode = bench.random_record(5), bench.random_record(4)
    await bench.pulse_errors(check=check, decode=decode)
    arrive(check, decode)
    await check_head()

    # A pop of 0 or with no strobe does nothing
    await bench.write(ERR_POP, 0)
    await bench.write(ERR_POP, 1, strobe=0xE)
    await check_head()

    # Fill past the top, one and two records per cycle
    for _ in range(12):
        check = bench.random_record(rng.choice([5, 6])) if rng.random() < 0.5 else None
        decode = bench.random_record(rng.choice([2, 3, 4])) if rng.random() < 0.7 or check is None else None
        await bench.pulse_errors(check=check, decode=decode)
        arrive(check, decode)
    assert len(log) == LOG_DEPTH and dropped > 0
    await check_head()
    assert await bench.read(IRQ_STATUS) & IRQ_DROPPED

    # Pops in order
    for _ in range(3):
        await bench.write(ERR_POP, 1)
        log.popleft()
        await check_head()

    # Two records into a log with one place left: the check error is kept
    while len(log) < LOG_DEPTH - 1:
        record = bench.random_record()
        await bench.pulse_errors(decode=record)
        arrive(None, record)
    check, decode = bench.random_record(6), bench.random_record(3)
    await bench.pulse_errors(check=check, decode=decode)
    arrive(check, decode)
    assert log[-1] == check
    await check_head()

    # A pop of a full log in the cycle that a record arrives makes room for it
    late = bench.random_record(5)
    await bench.write(ERR_POP, 1, in_access=lambda: bench.present_errors(check=late),
                      after_access=bench.present_errors)
    log.popleft()
    arrive(late, None)
    await check_head()

    # Saturation at 255
    for _ in range(140):
        await bench.pulse_errors(check=bench.random_record(5), decode=bench.random_record(2))
        dropped = min(dropped + 2, DROP_MAX)
    await check_head()
    assert dropped == DROP_MAX

    # A write without byte 0 keeps the count, any write with it clears
    await bench.write(ERR_DROPPED, 0xFFFF_FFFF, strobe=0xE)
    await check_head()
    await bench.write(ERR_DROPPED, rng.randrange(1 << 32), strobe=0x1)
    dropped = 0
    await check_head()

    # A drop in the cycle of the clear is counted
    record = bench.random_record()
    await bench.write(ERR_DROPPED, 0, in_access=lambda: bench.present_errors(decode=record),
                      after_access=bench.present_errors)
    dropped = 1
    await check_head()

    # Drain, then a pop of the empty log changes nothing
    while log:
        await bench.write(ERR_POP, 1)
        log.popleft()
    await check_head()
    await bench.write(ERR_POP, 1)
    await check_head()
    record = bench.random_record(4)
    await bench.pulse_errors(decode=record)
    arrive(None, record)
    await check_head()


@cocotb.test()
async def test_interrupt(dut):
    """W1C status, enable mask, o_irq one cycle later, event beats clear."""
    bench = Bench(dut, seed=13)
    await bench.start()

    assert await bench.read(IRQ_STATUS) == IRQ_INIT_DONE
    await bench.cycles(3)
    await ReadOnly()
    assert int(dut.o_irq.value) == 0, "o_irq high with IRQ_ENABLE at 0"
    await FallingEdge(dut.i_clk)

    # Enabling a set bit raises o_irq one cycle after the write lands
    await bench.write(IRQ_ENABLE, IRQ_INIT_DONE)
    await ReadOnly()
    assert int(dut.o_irq.value) == 1, "o_irq low one cycle after enable"
    await FallingEdge(dut.i_clk)

    # W1C of another bit keeps it, of this bit clears it
    await bench.write(IRQ_STATUS, IRQ_ERROR | IRQ_DROPPED, strobe=0xF)
    assert await bench.read(IRQ_STATUS) == IRQ_INIT_DONE
    await bench.write(IRQ_STATUS, IRQ_INIT_DONE, strobe=0xE)
    assert await bench.read(IRQ_STATUS) == IRQ_INIT_DONE, "W1C without byte 0 cleared the bit"
    await bench.write(IRQ_STATUS, IRQ_INIT_DONE)
    await ReadOnly()
    assert int(dut.o_irq.value) == 0, "o_irq high one cycle after the clear"
    await FallingEdge(dut.i_clk)
    assert await bench.read(IRQ_STATUS) == 0

    # An error sets ERROR in the next cycle and o_irq one cycle after that
    await bench.write(IRQ_ENABLE, IRQ_ERROR)
    bench.present_errors(decode=bench.random_record(2))
    await FallingEdge(dut.i_clk)
    bench.present_errors()
    await ReadOnly()
    assert int(dut.o_irq.value) == 0, "o_irq rose in the cycle the status bit was set"
    await FallingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_irq.value) == 1, "o_irq not high one cycle after the status bit"
    await FallingEdge(dut.i_clk)

    # An error in the cycle of the clear wins
    await bench.write(IRQ_STATUS, IRQ_ERROR, in_access=lambda: bench.present_errors(check=bench.random_record(6)),
                      after_access=bench.present_errors)
    assert await bench.read(IRQ_STATUS) & IRQ_ERROR, "clear beat an event of the same cycle"
    await bench.write(IRQ_STATUS, IRQ_ERROR)
    assert await bench.read(IRQ_STATUS) & IRQ_ERROR == 0

    # Masked bits never reach o_irq
    await bench.write(IRQ_ENABLE, IRQ_DROPPED | IRQ_LOW_WATER)
    await bench.pulse_errors(decode=bench.random_record(3))
    await bench.cycles(3)
    await ReadOnly()
    assert int(dut.o_irq.value) == 0, "o_irq high for a masked bit"
    await FallingEdge(dut.i_clk)
    await bench.write(IRQ_ENABLE, 0)


@cocotb.test()
async def test_reinit(dut):
    """CTRL.REINIT pulses o_reinit once and reads 1 until the pool is built."""
    bench = Bench(dut, seed=17)
    await bench.start()
    await bench.write(IRQ_STATUS, 0xF)

    # Writing 0, or 1 without byte 0, does nothing
    await bench.write(CTRL, 0)
    assert bench.last_reinit == 0
    await bench.write(CTRL, 1, strobe=0xE)
    assert bench.last_reinit == 0
    assert await bench.read(CTRL) == 0

    for _ in range(2):
        # The request is passed on in the access cycle of the write, and the
        # initializer drops its done in the next cycle
        def drop_done() -> None:
            dut.i_init_done.value = 0

        await bench.write(CTRL, 1, after_access=drop_done)
        assert bench.last_reinit == 1, "o_reinit not high in the access cycle"
        assert await bench.read(CTRL) == 1
        assert await bench.read(STATUS) & 1 == 1

        # A second write while it reads 1 is ignored
        await bench.write(CTRL, 1)
        assert bench.last_reinit == 0, "o_reinit pulsed while CTRL.REINIT reads 1"
        await bench.cycles(20)
        assert await bench.read(IRQ_STATUS) & IRQ_INIT_DONE == 0

        dut.i_init_done.value = 1
        await FallingEdge(dut.i_clk)
        assert await bench.read(CTRL) == 0, "CTRL.REINIT still 1 after the pool is built"
        assert await bench.read(STATUS) & 1 == 0
        assert await bench.read(IRQ_STATUS) & IRQ_INIT_DONE, "INIT_DONE not set after the rebuild"
        await bench.write(IRQ_STATUS, 0xF)



@cocotb.test()
async def test_reinit_while_building(dut):
    """A CTRL.REINIT write is taken only if the initializer is done in its
    access cycle, whatever the setup cycle showed."""
    bench = Bench(dut, seed=19)
    await bench.start()

    def set_done(done: int):
        def apply() -> None:
            dut.i_init_done.value = done
        return apply

    # Build after reset, where CTRL.REINIT reads 0
    dut.i_init_done.value = 0
    await bench.cycles(2)
    for _ in range(3):
        await bench.write(CTRL, 1)
        assert bench.last_reinit == 0, "o_reinit pulsed while the build after reset runs"
        assert await bench.read(CTRL) == 0, "an ignored REINIT set CTRL.REINIT"
        assert await bench.read(STATUS) & 1 == 1

    # Done rises in the access cycle of the next write, which is taken
    await bench.write(CTRL, 1, in_access=set_done(1), after_access=set_done(0))
    assert bench.last_reinit == 1, "REINIT with done in its access cycle was not taken"
    assert await bench.read(CTRL) == 1
    await bench.write(CTRL, 1)
    assert bench.last_reinit == 0, "o_reinit pulsed during a REINIT build"

    # Same at the end of a REINIT build, where the setup cycle reads CTRL.REINIT 1
    await bench.write(CTRL, 1, in_access=set_done(1), after_access=set_done(0))
    assert bench.last_reinit == 1, "REINIT in the first done cycle after a REINIT build was not taken"
    assert await bench.read(CTRL) == 1

    # Done falls in the access cycle, so the write finds the initializer busy
    dut.i_init_done.value = 1
    await bench.cycles(1)
    assert await bench.read(CTRL) == 0
    await bench.write(CTRL, 1, in_access=set_done(0))
    assert bench.last_reinit == 0, "REINIT taken although the access cycle found the initializer busy"
    dut.i_init_done.value = 1
    await bench.cycles(1)
    assert await bench.read(CTRL) == 0


# Runner

COCOTB_TESTS = 7

BUILDS = [
    pytest.param(1 << 12, 4, 1, 1, 1, id="p4096_o4_s1_r1"),
    pytest.param(1 << 14, 7, 4, 3, 5, id="p16384_o7_s4_r5"),
    pytest.param(1 << 20, 10, 8, 4, 8, id="p1m_o10_s8_r8"),
]


@pytest.mark.parametrize("num_pages,max_order,num_streams,rsp_slots,num_rsv", BUILDS)
def test_regs_unit(num_pages: int, max_order: int, num_streams: int, rsp_slots: int, num_rsv: int) -> None:
    from cocotb_tools import runner as cocotb_runner
    from cocotb_tools.check_results import get_results

    # The machines are shared, so the C++ build stays at two jobs
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

    here = Path(__file__).resolve().parent
    build_root = Path(os.environ.get("TKV_UNIT_BUILD", REPO / "build" / "unit" / "regs"))
    build_dir = build_root / f"p{num_pages}_o{max_order}_s{num_streams}_r{num_rsv}"
    parameters = {"NUM_PAGES": num_pages, "MAX_ORDER": max_order, "NUM_STREAMS": num_streams,
                  "RSP_SLOTS": rsp_slots, "NUM_RSV": num_rsv}
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[REPO / "rtl" / name for name in ("tkv_pkg.sv", "tkv_watermark.sv", "tkv_err_log.sv", "tkv_regs.sv")]
        + [here / "tb_regs.sv"],
        hdl_toplevel="tb_regs",
        parameters=parameters,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"],
        build_dir=build_dir,
        always=False,
    )
    sim.test(
        test_module="test_regs",
        hdl_toplevel="tb_regs",
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={"PYTHONPATH": str(here), "TKV_NUM_PAGES": str(num_pages), "TKV_MAX_ORDER": str(max_order),
                   "TKV_NUM_STREAMS": str(num_streams), "TKV_RSP_SLOTS": str(rsp_slots), "TKV_NUM_RSV": str(num_rsv)},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+19"],
        results_xml=str(build_dir / "results.xml"),
        seed=1,
    )
    total, failed = get_results(build_dir / "results.xml")
    assert total == COCOTB_TESTS, f"{total} cocotb tests ran, {COCOTB_TESTS} expected"
    assert failed == 0, f"{failed} cocotb tests failed"
