"""Unit tests of the translation unit's register block and directory, checked
cycle by cycle against models written from the register table and the unit
ports."""

from __future__ import annotations

import os
import random
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

REPO = Path(__file__).resolve().parents[3]

# Register map
ID, PARAMS, TLB_PARAMS, CTRL, STATUS = 0x000, 0x004, 0x008, 0x00C, 0x010
IRQ_STATUS, IRQ_ENABLE = 0x014, 0x018
DIR_INDEX, DIR_BASE_LO, DIR_BASE_HI, DIR_CAPACITY = 0x020, 0x024, 0x028, 0x02C
DIR_CTRL, DIR_GEN, INV_BLOCK, CMD = 0x030, 0x034, 0x038, 0x03C
CNT_LOOKUP, CNT_HIT, CNT_MISS, CNT_MERGE, CNT_BUS_ERROR = 0x040, 0x044, 0x048, 0x04C, 0x050
ERR_LEVEL, ERR_DROPPED, ERR_INFO, ERR_BLOCK, ERR_POP = 0x060, 0x064, 0x068, 0x06C, 0x070

ACCESS = {
    ID: "RO", PARAMS: "RO", TLB_PARAMS: "RO", CTRL: "RW", STATUS: "RO", IRQ_STATUS: "W1C",
    IRQ_ENABLE: "RW", DIR_INDEX: "RW", DIR_BASE_LO: "RW", DIR_BASE_HI: "RW", DIR_CAPACITY: "RW",
    DIR_CTRL: "RW", DIR_GEN: "RO", INV_BLOCK: "RW", CMD: "RW", CNT_LOOKUP: "RW", CNT_HIT: "RW",
    CNT_MISS: "RW", CNT_MERGE: "RW", CNT_BUS_ERROR: "RW", ERR_LEVEL: "RO", ERR_DROPPED: "RW",
    ERR_INFO: "RO", ERR_BLOCK: "RO", ERR_POP: "RW",
}
GUARDED = {CMD, DIR_INDEX, DIR_BASE_LO, DIR_BASE_HI, DIR_CAPACITY, DIR_CTRL, INV_BLOCK}
COUNTERS = {CNT_LOOKUP: "lookup", CNT_HIT: "hit", CNT_MISS: "miss", CNT_MERGE: "merge",
            CNT_BUS_ERROR: "bus_error"}

ID_VALUE = 0x54580001
CTRL_RESET = 0x30
CTRL_MASK = 0x7F1
IRQ_BUS_ERROR, IRQ_PROTOCOL, IRQ_DROPPED, IRQ_CMD_DONE = 1, 2, 4, 8
LOG_DEPTH = 8
DROPPED_MAX = 255
COUNTER_MASK = (1 << 32) - 1

OP_NONE, OP_WRITE, OP_READ, OP_INVALIDATE = 0, 1, 2, 3
KIND_RSVD = 3
ERR_SLVERR, ERR_DECERR, ERR_BAD_ID, ERR_NO_LAST, ERR_EXOKAY = 1, 2, 3, 4, 5

# Packed structures at the package's largest widths, lowest field first
SEQ_MAX_W, BLOCK_MAX_W, BASE_MAX_W, CAPACITY_MAX_W, GEN_MAX_W, SLOT_W = 10, 20, 42, 21, 4, 7
ITEM_LOOKUP, ITEM_PAIR, ITEM_SEQ, ITEM_ALL, ITEM_WRITE, ITEM_READ = range(6)


def mask(width: int) -> int:
    return (1 << width) - 1


def pack(fields: list[tuple[int, int]]) -> int:
    """Fields as (value, width), lowest first."""
    word, shift = 0, 0
    for value, width in fields:
        word |= (value & mask(width)) << shift
        shift += width
    return word


def byte_mask(strobe: int) -> int:
    return sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)


def merge(old: int, data: int, strobe: int) -> int:
    bytes_ = byte_mask(strobe)
    return (old & ~bytes_) | (data & bytes_)


@dataclass
class Build:
    num_ports: int = 8
    tag_w: int = 8
    seq_w: int = 8
    block_w: int = 16
    tlb_sets: int = 64
    tlb_ways: int = 4
    num_mshr: int = 8
    rsp_depth: int = 8
    addr_w: int = 40
    gen_w: int = 4

    @classmethod
    def from_env(cls) -> "Build":
        names = ["num_ports", "tag_w", "seq_w", "block_w", "tlb_sets", "tlb_ways", "num_mshr", "rsp_depth",
                 "addr_w", "gen_w"]
        return cls(**{name: int(os.environ[f"TKV_XL_{name.upper()}"]) for name in names})

    @property
    def base_w(self) -> int:
        return self.addr_w - 6

    def params_value(self) -> int:
        return ((self.num_ports - 1) | (self.tag_w - 1) << 4 | self.seq_w << 8 | self.block_w << 16
                | self.addr_w << 24)

    def tlb_params_value(self) -> int:
        return ((self.tlb_sets.bit_length() - 1) | self.tlb_ways << 4 | (self.num_mshr - 1) << 8
                | (self.rsp_depth - 1) << 12 | self.gen_w << 16)


@dataclass
class Events:
    lookup: int = 0
    hit: int = 0
    miss: int = 0
    merge: int = 0
    take_merges: int = 0
    bus_error: int = 0

    def word(self) -> int:
        return pack([(self.bus_error, 1), (self.take_merges, SLOT_W + 1), (self.merge, 1), (self.miss, 1),
                      (self.hit, 1), (self.lookup, 1)])

    def any(self) -> bool:
        return bool(self.lookup or self.hit or self.miss or self.merge or self.take_merges or self.bus_error)

    def increments(self) -> dict[str, int]:
        return {"lookup": self.lookup, "hit": self.hit, "miss": self.miss,
                "merge": self.merge + self.take_merges, "bus_error": self.bus_error}


@dataclass
class Record:
    kind: int
    arid: int
    seq: int
    block: int

    def word(self) -> int:
        return pack([(self.block, BLOCK_MAX_W), (self.seq, SEQ_MAX_W), (self.arid, 4), (self.kind, 3)])


@dataclass
class DirRead:
    base: int = 0
    capacity: int = 0
    enable: int = 0
    gen: int = 0

    def word(self) -> int:
        return pack([(self.gen, GEN_MAX_W), (self.enable, 1), (self.capacity, CAPACITY_MAX_W),
                     (self.base, BASE_MAX_W)])


@dataclass
class Side:
    """Inputs of the register block other than APB, for one cycle."""
    rst_n: int = 1
    busy: int = 0
    cmd_done: int = 0
    read_done: int = 0
    read: DirRead = field(default_factory=DirRead)
    events: Events = field(default_factory=Events)
    err: Record | None = None
    outstanding: int = 0
    idle: int = 1


@dataclass
class Apb:
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0


class RegsModel:
    """The register table as a cycle model. Cycle c ends at edge c, and every
    input of cycle c takes effect at that edge."""

    def __init__(self, build: Build) -> None:
        self.build = build
        self.reset()

    def reset(self) -> None:
        self.ctrl = CTRL_RESET
        self.irq_status = 0
        self.irq_enable = 0
        self.irq_line = 0
        self.dir_index = 0
        self.dir_base = 0
        self.dir_capacity = 0
        self.dir_enable = 0
        self.dir_gen = 0
        self.inv_block = 0
        self.counters = {name: 0 for name in COUNTERS.values()}
        # The counters add the events of the cycle before, two edges after the event
        self.pending_increments = {name: 0 for name in COUNTERS.values()}
        self.events_before = False
        self.log: deque[Record] = deque()
        self.dropped = 0
        self.access = None

    # Register views

    def base_address(self) -> int:
        return self.dir_base << 6

    def read_value(self, address: int, side: Side) -> int:
        b = self.build
        head = self.log[0] if self.log else None
        if address == ID:
            return ID_VALUE
        if address == PARAMS:
            return b.params_value()
        if address == TLB_PARAMS:
            return b.tlb_params_value()
        if address == CTRL:
            return self.ctrl
        if address == STATUS:
            idle = int(side.idle and not self.events_before and not side.events.any())
            return idle | side.busy << 1 | side.outstanding << 8
        if address == IRQ_STATUS:
            return self.irq_status
        if address == IRQ_ENABLE:
            return self.irq_enable
        if address == DIR_INDEX:
            return self.dir_index
        if address == DIR_BASE_LO:
            return self.base_address() & 0xFFFF_FFFF
        if address == DIR_BASE_HI:
            return self.base_address() >> 32
        if address == DIR_CAPACITY:
            return self.dir_capacity
        if address == DIR_CTRL:
            return self.dir_enable
        if address == DIR_GEN:
            return self.dir_gen
        if address == INV_BLOCK:
            return self.inv_block
        if address in (CMD, ERR_POP):
            return 0
        if address in COUNTERS:
            return self.counters[COUNTERS[address]]
        if address == ERR_LEVEL:
            return len(self.log)
        if address == ERR_DROPPED:
            return self.dropped
        if address == ERR_INFO:
            return 0 if head is None else head.kind | head.arid << 4 | head.seq << 16
        if address == ERR_BLOCK:
            return 0 if head is None else head.block
        raise AssertionError(f"no value for 0x{address:03x}")

    @staticmethod
    def setup_error(apb: Apb) -> bool:
        address = apb.paddr
        if address & 3 or address not in ACCESS:
            return True
        if apb.pwrite and ACCESS[address] == "RO":
            return True
        if apb.pwrite and address == CMD and apb.pstrb & 1:
            return apb.pwdata & 3 == OP_INVALIDATE and apb.pwdata >> 4 & 3 == KIND_RSVD
        return False

    # One cycle

    def expect(self, apb: Apb, side: Side) -> dict:
        """Outputs of this cycle, from the state that the last edge left."""
        out = {"o_irq": self.irq_line, "o_ctrl": self.ctrl,
               "o_cmd_setup": int(bool(apb.psel and not apb.penable and apb.pwrite and apb.paddr == CMD)),
               "o_cmd_valid": 0, "accepted": False}
        access = self.access
        if access is not None:
            out["o_pready"] = 1
            refused = access["address"] in GUARDED and access["write"] and not access["error"] and side.busy
            out["o_pslverr"] = int(access["error"] or refused)
            out["accepted"] = access["write"] and not out["o_pslverr"]
            if not access["write"] and not access["error"]:
                out["o_prdata"] = access["value"]
            if out["accepted"] and access["address"] == CMD and access["strobe"] & 1:
                op = access["data"] & 3
                if op != OP_NONE:
                    out["o_cmd_valid"] = 1
                    out["o_cmd_op"] = op
                    if op == OP_INVALIDATE:
                        out["o_cmd_kind"] = access["data"] >> 4 & 3
                    out["o_cmd_seq"] = self.dir_index
                    out["o_cmd_block"] = self.inv_block
                    out["o_cmd_write"] = pack([(self.dir_enable, 1), (self.dir_capacity, CAPACITY_MAX_W),
                                               (self.dir_base, BASE_MAX_W)])
        return out

    def edge(self, apb: Apb, side: Side, out: dict) -> None:
        """The state changes at the edge that ends the cycle."""
        b = self.build
        if not side.rst_n:
            self.reset()
            return

        # A read returns the value of its setup cycle
        captured = None
        if apb.psel and not apb.penable:
            error = self.setup_error(apb)
            captured = {"address": apb.paddr, "write": bool(apb.pwrite), "data": apb.pwdata,
                        "strobe": apb.pstrb, "error": error,
                        "value": None if error or apb.pwrite else self.read_value(apb.paddr, side)}

        access = self.access if out["accepted"] else None
        address = access["address"] if access else None
        data = access["data"] if access else 0
        strobe = access["strobe"] if access else 0
        byte0 = bool(strobe & 1)

        # Counters
        for reg, name in COUNTERS.items():
            base = 0 if address == reg and byte0 else self.counters[name]
            self.counters[name] = (base + self.pending_increments[name]) & COUNTER_MASK
        self.pending_increments = side.events.increments()
        self.events_before = side.events.any()

        # Error log, with the pop ahead of the arrival
        if address == ERR_POP and byte0 and data & 1 and self.log:
            self.log.popleft()
        if address == ERR_DROPPED and byte0:
            self.dropped = 0
        drop = False
        if side.err is not None:
            if len(self.log) < LOG_DEPTH:
                self.log.append(side.err)
            else:
                drop = True
                self.dropped = min(DROPPED_MAX, self.dropped + 1)

        # Interrupt, where an event at the clear's edge wins
        self.irq_line = int(bool(self.irq_status & self.irq_enable))
        events = 0
        if side.err is not None and side.err.kind in (ERR_SLVERR, ERR_DECERR):
            events |= IRQ_BUS_ERROR
        if side.err is not None and side.err.kind in (ERR_BAD_ID, ERR_NO_LAST, ERR_EXOKAY):
            events |= IRQ_PROTOCOL
        if drop:
            events |= IRQ_DROPPED
        if side.cmd_done:
            events |= IRQ_CMD_DONE
        cleared = data & 0xF if address == IRQ_STATUS and byte0 else 0
        self.irq_status = (self.irq_status & ~cleared) | events

        # READ load
        if side.read_done:
            self.dir_base = side.read.base & mask(b.base_w)
            self.dir_capacity = side.read.capacity & mask(b.block_w + 1)
            self.dir_enable = side.read.enable & 1
            self.dir_gen = side.read.gen & mask(b.gen_w)

        # Writes
        if address == CTRL:
            self.ctrl = merge(self.ctrl, data, strobe) & CTRL_MASK
        elif address == IRQ_ENABLE:
            self.irq_enable = merge(self.irq_enable, data, strobe) & 0xF
        elif address == DIR_INDEX:
            self.dir_index = merge(self.dir_index, data, strobe) & mask(b.seq_w)
        elif address == DIR_BASE_LO:
            full = self.base_address()
            low = merge(full & 0xFFFF_FFFF, data, strobe) & 0xFFFF_FFC0
            self.dir_base = ((full & ~0xFFFF_FFFF) | low) >> 6 & mask(b.base_w)
        elif address == DIR_BASE_HI:
            full = self.base_address()
            high = merge(full >> 32, data, strobe) & mask(b.addr_w - 32)
            self.dir_base = ((high << 32) | (full & 0xFFFF_FFFF)) >> 6 & mask(b.base_w)
        elif address == DIR_CAPACITY:
            self.dir_capacity = merge(self.dir_capacity, data, strobe) & mask(b.block_w + 1)
        elif address == DIR_CTRL:
            self.dir_enable = merge(self.dir_enable, data, strobe) & 1
        elif address == INV_BLOCK:
            self.inv_block = merge(self.inv_block, data, strobe) & mask(b.block_w)

        self.access = captured


class RegsBench:
    """Drives the register block one cycle at a time and checks every cycle
    against the model. A small environment stands in for the invalidation
    control: BUSY rises in the cycle after a command and after a channel
    invalidation, and CMD_DONE and the READ load come in its last busy cycle."""

    def __init__(self, dut, rng: random.Random) -> None:
        self.dut = dut
        self.rng = rng
        self.build = Build.from_env()
        self.model = RegsModel(self.build)
        self.cycle_count = 0
        self.busy_left = 0
        self.busy_op = None
        self.last_cmd_access = False
        self.last_cmd_valid = None
        self.channel_rate = 0.0
        self.observed = {"refused": 0, "commands": 0, "drops": 0}

    async def start(self) -> None:
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        for name in ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb", "i_pprot", "i_busy",
                     "i_cmd_done", "i_read_done", "i_read", "i_events", "i_err_valid", "i_err_rec",
                     "i_outstanding", "i_dir_pick", "i_dir_item", "i_dir_write", "i_dir_fill_seq"):
            getattr(dut, name).value = 0
        dut.i_idle.value = 1
        dut.i_rst_n.value = 0
        await FallingEdge(dut.i_clk)
        for _ in range(3):
            await self.cycle(Apb(), Side(rst_n=0))
        await self.cycle(Apb(), Side())
        await self.cycle(Apb(), Side())

    def environment(self, side: Side) -> Side:
        """BUSY, CMD_DONE and the READ load of this cycle."""
        if self.last_cmd_valid is not None:
            op = self.last_cmd_valid
            self.busy_op = op
            self.busy_left = self.rng.randint(1, 5) if op == OP_READ else self.rng.randint(1, 10)
        elif self.busy_left == 0 and not self.last_cmd_access and self.rng.random() < self.channel_rate:
            self.busy_op = None
            self.busy_left = self.rng.randint(1, 8)
        if self.busy_left:
            side.busy = 1
            self.busy_left -= 1
            if self.busy_left == 0 and self.busy_op is not None:
                side.cmd_done = 1
                if self.busy_op == OP_READ:
                    b = self.build
                    side.read_done = 1
                    side.read = DirRead(self.rng.getrandbits(BASE_MAX_W), self.rng.getrandbits(CAPACITY_MAX_W),
                                        self.rng.getrandbits(1), self.rng.getrandbits(GEN_MAX_W))
                    if self.rng.random() < 0.5:
                        side.read.base &= mask(b.base_w)
                        side.read.capacity &= mask(b.block_w + 1)
        return side

    def reset_environment(self) -> None:
        self.busy_left = 0
        self.busy_op = None
        self.last_cmd_valid = None
        self.last_cmd_access = False

    async def cycle(self, apb: Apb, side: Side) -> dict:
        """One cycle, from the falling edge before its end to the next."""
        dut = self.dut
        if side.rst_n:
            side = self.environment(side)
        else:
            self.reset_environment()
        dut.i_rst_n.value = side.rst_n
        dut.i_psel.value = apb.psel
        dut.i_penable.value = apb.penable
        dut.i_pwrite.value = apb.pwrite
        dut.i_paddr.value = apb.paddr
        dut.i_pwdata.value = apb.pwdata
        dut.i_pstrb.value = apb.pstrb
        dut.i_pprot.value = self.rng.randrange(8)
        dut.i_busy.value = side.busy
        dut.i_cmd_done.value = side.cmd_done
        dut.i_read_done.value = side.read_done
        dut.i_read.value = side.read.word() if side.read_done else self.rng.getrandbits(68)
        dut.i_events.value = side.events.word()
        dut.i_err_valid.value = int(side.err is not None)
        dut.i_err_rec.value = side.err.word() if side.err is not None else self.rng.getrandbits(37)
        dut.i_outstanding.value = side.outstanding
        dut.i_idle.value = side.idle
        await ReadOnly()

        expected = self.model.expect(apb, side)
        where = f"cycle {self.cycle_count}"
        for name, value in expected.items():
            if name == "accepted":
                continue
            seen = int(getattr(dut, name).value)
            assert seen == value, f"{where}: {name} is 0x{seen:x}, the model gives 0x{value:x}"
        if "o_pready" not in expected and side.rst_n:
            assert int(dut.o_pslverr.value) == 0, f"{where}: o_pslverr high outside an access cycle"

        if expected.get("o_pslverr") and self.model.access["address"] in GUARDED and side.busy:
            self.observed["refused"] += 1
        self.observed["commands"] += expected["o_cmd_valid"]
        self.last_cmd_valid = expected.get("o_cmd_op") if expected["o_cmd_valid"] else None
        self.last_cmd_access = bool(self.model.access and self.model.access["address"] == CMD
                                    and self.model.access["write"])
        if side.err is not None and len(self.model.log) == LOG_DEPTH:
            self.observed["drops"] += 1
        self.model.edge(apb, side, expected)
        self.cycle_count += 1
        await FallingEdge(dut.i_clk)
        return expected

    async def idle(self, count: int, side_of=None) -> None:
        for _ in range(count):
            await self.cycle(Apb(), side_of() if side_of else Side())

    async def access(self, address: int, write: bool, data: int = 0, strobe: int = 0xF,
                     setup_side: Side | None = None, access_side: Side | None = None) -> dict:
        """One transfer of two cycles. Returns the model's outputs of the access cycle."""
        setup = Apb(1, 0, int(write), address, data, strobe if write else 0)
        await self.cycle(setup, setup_side or Side())
        return await self.cycle(Apb(1, 1, setup.pwrite, address, data, setup.pstrb), access_side or Side())

    async def read(self, address: int, setup_side: Side | None = None) -> int:
        out = await self.access(address, False, setup_side=setup_side)
        assert not out["o_pslverr"], f"read of 0x{address:03x} returned PSLVERR"
        return out["o_prdata"]

    async def write(self, address: int, data: int, strobe: int = 0xF, access_side: Side | None = None) -> dict:
        return await self.access(address, True, data, strobe, access_side=access_side)


# Register block tests

@cocotb.test()
async def test_register_map(dut):
    """Reset values, the decode of every word and the refusals of RO and
    unmapped addresses."""
    bench = RegsBench(dut, random.Random(11))
    await bench.start()
    b = bench.build

    assert await bench.read(ID) == 0x54580001
    assert await bench.read(PARAMS) == b.params_value()
    assert await bench.read(TLB_PARAMS) == b.tlb_params_value()
    assert await bench.read(CTRL) == 0x30
    assert await bench.read(STATUS) == 1
    for address in sorted(ACCESS):
        if address not in (ID, PARAMS, TLB_PARAMS, CTRL, STATUS):
            assert await bench.read(address) == 0, f"0x{address:03x} is not 0 after reset"

    # Every word of the first 256 bytes, the top word, and unaligned offsets
    for address in list(range(0, 0x100, 4)) + [0xFFC, 0x800]:
        out = await bench.access(address, False)
        assert out["o_pslverr"] == int(address not in ACCESS)
        out = await bench.write(address, 0xFFFF_FFFF, 0xF)
        # All ones in CMD is OP 3 with KIND 3
        assert out["o_pslverr"] == int(address not in ACCESS or ACCESS[address] == "RO" or address == CMD)
    for address in (ID + 1, CTRL + 2, DIR_INDEX + 3, CMD + 1, ERR_POP + 2):
        assert (await bench.access(address, False))["o_pslverr"] == 1
        assert (await bench.write(address, 0xFFFF_FFFF))["o_pslverr"] == 1

    # Written values read back under the build's widths
    assert await bench.read(CTRL) == CTRL_MASK
    assert await bench.read(DIR_INDEX) == mask(b.seq_w)
    assert await bench.read(DIR_BASE_LO) == 0xFFFF_FFC0
    assert await bench.read(DIR_BASE_HI) == mask(b.addr_w - 32)
    assert await bench.read(DIR_CAPACITY) == mask(b.block_w + 1)
    assert await bench.read(INV_BLOCK) == mask(b.block_w)
    assert await bench.read(DIR_GEN) == 0
    assert await bench.read(ID) == 0x54580001


@cocotb.test()
async def test_byte_strobes(dut):
    """Each byte strobe alone, on every register with more than one byte."""
    bench = RegsBench(dut, random.Random(12))
    await bench.start()
    for address in (CTRL, DIR_BASE_LO, DIR_BASE_HI, DIR_CAPACITY, INV_BLOCK, DIR_INDEX):
        await bench.write(address, 0)
        for lane in range(4):
            await bench.write(address, 0xA5C3_5A3C, 1 << lane)
            await bench.read(address)
        await bench.write(address, 0xFFFF_FFFF, 0)
        await bench.read(address)
    # A W1C and a pop without strobe 0 do nothing
    await bench.cycle(Apb(), Side(err=Record(ERR_SLVERR, 1, 2, 4)))
    await bench.idle(1)
    await bench.write(IRQ_STATUS, 0xF, 0xE)
    assert await bench.read(IRQ_STATUS) == IRQ_BUS_ERROR
    await bench.write(ERR_POP, 1, 0xE)
    assert await bench.read(ERR_LEVEL) == 1
    await bench.write(ERR_POP, 0xFFFF_FFFE, 0xF)
    assert await bench.read(ERR_LEVEL) == 1
    await bench.write(ERR_POP, 1, 0x1)
    assert await bench.read(ERR_LEVEL) == 0


@cocotb.test()
async def test_commands_and_refusals(dut):
    """CMD starts a command only with OP not 0 and strobe 0, OP 3 with KIND 3
    is refused, and every guarded write is refused while BUSY is 1 in its
    access cycle."""
    bench = RegsBench(dut, random.Random(13))
    await bench.start()
    b = bench.build

    await bench.write(DIR_INDEX, 5)
    await bench.write(INV_BLOCK, 0x77)
    await bench.write(DIR_BASE_LO, 0x1234_5678)
    await bench.write(DIR_CAPACITY, 40)
    await bench.write(DIR_CTRL, 1)

    out = await bench.write(CMD, OP_NONE)
    assert out["o_cmd_valid"] == 0 and out["o_pslverr"] == 0
    out = await bench.write(CMD, OP_WRITE, 0xE)
    assert out["o_cmd_valid"] == 0 and out["o_pslverr"] == 0
    out = await bench.write(CMD, OP_INVALIDATE | KIND_RSVD << 4)
    assert out["o_pslverr"] == 1 and out["o_cmd_valid"] == 0
    out = await bench.write(CMD, OP_INVALIDATE | KIND_RSVD << 4, 0xE)
    assert out["o_pslverr"] == 0 and out["o_cmd_valid"] == 0

    for kind in range(3):
        out = await bench.write(CMD, OP_INVALIDATE | kind << 4)
        assert out["o_cmd_valid"] == 1 and out["o_cmd_kind"] == kind
        assert out["o_cmd_seq"] == 5 and out["o_cmd_block"] == 0x77
        await bench.idle(12)
    out = await bench.write(CMD, OP_WRITE)
    assert out["o_cmd_valid"] == 1
    assert out["o_cmd_write"] == pack([(1, 1), (40, CAPACITY_MAX_W), (0x1234_5640 >> 6, BASE_MAX_W)])
    await bench.idle(12)

    # The READ load reaches the data registers and DIR_GEN
    out = await bench.write(CMD, OP_READ)
    assert out["o_cmd_valid"] == 1 and out["o_cmd_op"] == OP_READ
    await bench.idle(6)
    assert await bench.read(STATUS) & 2 == 0
    assert await bench.read(DIR_GEN) == bench.model.dir_gen
    assert await bench.read(IRQ_STATUS) & IRQ_CMD_DONE

    # Refusals while BUSY, and the same writes accepted once it falls
    bench.busy_left = 200
    bench.busy_op = None
    for address in sorted(GUARDED):
        data = OP_WRITE if address == CMD else 0x5555_5555
        out = await bench.write(address, data)
        assert out["o_pslverr"] == 1 and out["o_cmd_valid"] == 0
        await bench.read(address)
    for address in (CTRL, IRQ_ENABLE, CNT_HIT, ERR_DROPPED, ERR_POP, IRQ_STATUS):
        assert (await bench.write(address, 0))["o_pslverr"] == 0
    bench.busy_left = 0
    await bench.idle(1)
    for address in sorted(GUARDED - {CMD}):
        assert (await bench.write(address, 0x5555_5555))["o_pslverr"] == 0
    assert bench.observed["refused"] == len(GUARDED)

    # BUSY rising at the edge between setup and access refuses the write
    bench.channel_rate = 0.0
    setup = Apb(1, 0, 1, DIR_INDEX, 3, 0xF)
    await bench.cycle(setup, Side())
    bench.busy_left = 3
    out = await bench.cycle(Apb(1, 1, 1, DIR_INDEX, 3, 0xF), Side())
    assert out["o_pslverr"] == 1
    await bench.idle(4)
    assert await bench.read(DIR_INDEX) == 0x5555_5555 & mask(b.seq_w)


@cocotb.test()
async def test_error_log_corners(dut):
    """A pop makes room for a record at the same edge, a drop at the edge of
    the clear is counted after it, and ERR_DROPPED saturates."""
    bench = RegsBench(dut, random.Random(14))
    await bench.start()
    b = bench.build
    rng = bench.rng

    def record(kind: int) -> Record:
        if kind == ERR_BAD_ID:
            return Record(kind, rng.randrange(16), 0, 0)
        return Record(kind, rng.randrange(b.num_mshr), rng.randrange(1 << b.seq_w),
                      rng.randrange(1 << b.block_w) & ~1)

    records = [record(1 + i % 5) for i in range(LOG_DEPTH)]
    for rec in records:
        await bench.cycle(Apb(), Side(err=rec))
    assert await bench.read(ERR_LEVEL) == LOG_DEPTH
    info = await bench.read(ERR_INFO)
    assert info == records[0].kind | records[0].arid << 4 | records[0].seq << 16
    assert await bench.read(ERR_BLOCK) == records[0].block

    # Pop at the edge at which a record arrives into the full log
    late = record(ERR_DECERR)
    out = await bench.write(ERR_POP, 1, access_side=Side(err=late))
    assert out["o_pslverr"] == 0
    assert await bench.read(ERR_LEVEL) == LOG_DEPTH
    assert await bench.read(ERR_DROPPED) == 0

    # One drop, then a clear at the edge of a second drop
    await bench.cycle(Apb(), Side(err=record(ERR_SLVERR)))
    assert await bench.read(ERR_DROPPED) == 1
    await bench.write(ERR_DROPPED, 0, 0x1, access_side=Side(err=record(ERR_NO_LAST)))
    assert await bench.read(ERR_DROPPED) == 1
    assert await bench.read(IRQ_STATUS) & IRQ_DROPPED

    # Saturation
    for _ in range(DROPPED_MAX + 20):
        await bench.cycle(Apb(), Side(err=record(ERR_EXOKAY)))
    assert await bench.read(ERR_DROPPED) == DROPPED_MAX
    await bench.write(ERR_DROPPED, 0xFFFF_FFFF, 0xE)
    assert await bench.read(ERR_DROPPED) == DROPPED_MAX
    await bench.write(ERR_DROPPED, 0xFFFF_FFFF, 0x1)
    assert await bench.read(ERR_DROPPED) == 0

    # Records leave in order, and the head reads as zero once the log is empty
    expected = [records[i] for i in range(1, LOG_DEPTH)] + [late]
    for rec in expected:
        assert await bench.read(ERR_BLOCK) == rec.block
        await bench.write(ERR_POP, 1)
    assert await bench.read(ERR_LEVEL) == 0
    assert await bench.read(ERR_INFO) == 0
    assert await bench.read(ERR_BLOCK) == 0
    assert (await bench.write(ERR_POP, 1))["o_pslverr"] == 0


@cocotb.test()
async def test_interrupt_timing(dut):
    """A beat's bit is seen by a read whose setup cycle follows the event's
    edge, o_irq one cycle later, and an event at the edge of the clear wins."""
    bench = RegsBench(dut, random.Random(15))
    await bench.start()

    await bench.write(IRQ_ENABLE, 0xF)
    # Event in the cycle before the setup cycle of the read
    await bench.cycle(Apb(), Side(err=Record(ERR_SLVERR, 3, 1, 2)))
    assert await bench.read(IRQ_STATUS) == IRQ_BUS_ERROR
    assert int(dut.o_irq.value) == 1

    # o_irq rises exactly two edges after the event's edge
    await bench.write(IRQ_STATUS, 0xF)
    await bench.idle(2)
    seen = []
    out = await bench.cycle(Apb(), Side(err=Record(ERR_BAD_ID, 9, 0, 0)))
    seen.append(out["o_irq"])
    for _ in range(3):
        seen.append((await bench.cycle(Apb(), Side()))["o_irq"])
    assert seen == [0, 0, 1, 1]

    # Clear at the edge of a new event of the same bit
    out = await bench.write(IRQ_STATUS, IRQ_PROTOCOL, access_side=Side(err=Record(ERR_NO_LAST, 2, 1, 0)))
    assert await bench.read(IRQ_STATUS) == IRQ_PROTOCOL
    await bench.write(IRQ_STATUS, IRQ_PROTOCOL)
    assert await bench.read(IRQ_STATUS) == 0
    out = await bench.cycle(Apb(), Side())
    assert out["o_irq"] == 0

    # CMD_DONE from the environment's last busy cycle
    out = await bench.write(CMD, OP_INVALIDATE | 2 << 4)
    assert out["o_cmd_valid"] == 1
    await bench.idle(12)
    assert await bench.read(IRQ_STATUS) == IRQ_CMD_DONE


@cocotb.test()
async def test_counters_and_status(dut):
    """Counters hold an event from two edges after it, a clear keeps the
    event still on its way, and STATUS.IDLE waits for it."""
    bench = RegsBench(dut, random.Random(16))
    await bench.start()

    await bench.cycle(Apb(), Side(events=Events(lookup=1, hit=1, merge=1, take_merges=5, bus_error=1)))
    await bench.idle(1)
    assert await bench.read(CNT_LOOKUP) == 1
    assert await bench.read(CNT_MERGE) == 6

    # The event of the setup cycle's previous cycle keeps IDLE at 0
    await bench.cycle(Apb(), Side(events=Events(miss=1)))
    status = await bench.read(STATUS)
    assert status & 1 == 0
    assert await bench.read(STATUS) & 1 == 1

    # A clear whose access cycle follows an event's cycle counts it afterwards
    setup = Apb(1, 0, 1, CNT_MISS, 0, 0x1)
    await bench.cycle(setup, Side(events=Events(miss=1)))
    await bench.cycle(Apb(1, 1, 1, CNT_MISS, 0, 0x1), Side())
    assert await bench.read(CNT_MISS) == 1

    # The miss unit gives OUTSTANDING a cycle late, so the setup cycle's input is shown
    await bench.cycle(Apb(), Side(outstanding=7))
    out = await bench.access(STATUS, False, setup_side=Side(outstanding=2))
    assert out["o_prdata"] >> 8 & 0x1F == 2


async def random_traffic(bench: RegsBench, cycles: int) -> None:
    rng = bench.rng
    b = bench.build
    bench.channel_rate = 0.04
    burst = 0
    addresses = list(ACCESS) + [0x01C, 0x054, 0x05C, 0x074, 0x0FC, 0x400]
    weights = [3 if a in GUARDED or a in (ERR_POP, ERR_INFO, ERR_LEVEL, STATUS) else 1 for a in addresses]

    def side() -> Side:
        nonlocal burst
        if burst == 0 and rng.random() < 0.01:
            burst = rng.randint(5, 40)
        rate = 0.6 if burst else 0.05
        burst = max(0, burst - 1)
        s = Side(idle=int(rng.random() < 0.6), outstanding=rng.randrange(b.num_mshr + 1))
        if rng.random() < 0.3:
            s.events = Events(*(int(rng.random() < 0.4) for _ in range(4)),
                              take_merges=rng.choice([0, 0, 1, rng.randrange(b.num_ports * b.rsp_depth)]),
                              bus_error=int(rng.random() < 0.2))
        if rng.random() < rate:
            kind = rng.randint(1, 5)
            if kind == ERR_BAD_ID:
                s.err = Record(kind, rng.randrange(16), 0, 0)
            else:
                s.err = Record(kind, rng.randrange(b.num_mshr), rng.randrange(1 << b.seq_w),
                               rng.randrange(1 << b.block_w) & ~1)
        return s

    end = bench.cycle_count + cycles
    while bench.cycle_count < end:
        if rng.random() < 0.003:
            for _ in range(rng.randint(1, 3)):
                reset_side = side()
                reset_side.rst_n = 0
                await bench.cycle(Apb(), reset_side)
            await bench.idle(2, side)
            continue
        for _ in range(rng.choice([0, 0, 0, 1, 2])):
            await bench.cycle(Apb(), side())
        address = rng.choices(addresses, weights)[0]
        if rng.random() < 0.05:
            address += rng.randint(1, 3)
        write = rng.random() < 0.55
        data = rng.getrandbits(32)
        if address == CMD:
            data = rng.randrange(4) | rng.randrange(4) << 4 | (rng.getrandbits(26) << 6 if rng.random() < 0.3 else 0)
        strobe = 0xF if rng.random() < 0.6 else rng.randrange(16)
        await bench.access(address, write, data, strobe, setup_side=side(), access_side=side())


@cocotb.test()
async def test_random_traffic(dut):
    """Random transfers, events, records, BUSY spells and resets against the model."""
    bench = RegsBench(dut, random.Random(17))
    await bench.start()
    await random_traffic(bench, 30000)
    observed = bench.observed
    dut._log.info(f"random traffic: {observed}")
    assert observed["commands"] > 50, observed
    assert observed["refused"] > 20, observed
    assert observed["drops"] > 5, observed


# Directory model and tests

@dataclass
class Pick:
    valid: int = 0
    item: int = ITEM_LOOKUP
    seq: int = 0
    block: int = 0
    port: int = 0
    entry: int = 0
    set_: int = 0

    def word(self) -> int:
        return pack([(self.set_, 8), (self.block, BLOCK_MAX_W), (self.seq, SEQ_MAX_W), (self.entry, 4),
                     (self.port, 3), (self.item, 3), (self.valid, 1)])


@dataclass
class Item:
    valid: int = 0
    item: int = ITEM_SEQ
    seq: int = 0
    block: int = 0

    def word(self) -> int:
        return pack([(self.block, BLOCK_MAX_W), (self.seq, SEQ_MAX_W), (self.item, 3), (self.valid, 1)])


def dir_write_word(base: int, capacity: int, enable: int) -> int:
    return pack([(enable, 1), (capacity, CAPACITY_MAX_W), (base, BASE_MAX_W)])


class DirModel:
    """Directory entries, enables and generations per the unit ports."""

    def __init__(self, build: Build) -> None:
        self.build = build
        self.reset()

    def reset(self) -> None:
        # BASE and CAPACITY are undefined after a reset until a WRITE sets them
        self.ram: dict[int, tuple[int, int]] = {}
        n = 1 << self.build.seq_w
        self.enable = [0] * n
        self.gen = [0] * n
        self.last_read = None

    def expect(self, pick: Pick, item: Item, fill_seq: int) -> dict:
        b = self.build
        out = {"o_dir_wrap": int(bool(item.valid and item.item in (ITEM_SEQ, ITEM_WRITE)
                                      and self.gen[item.seq] == mask(b.gen_w))),
               "o_dir_fill_gen": self.gen[fill_seq]}
        if self.last_read is not None:
            kind, seq, enable, gen, word = self.last_read
            out["o_dir_read_done"] = int(kind == ITEM_READ)
            out["read"] = (seq, enable, gen, word)
        else:
            out["o_dir_read_done"] = 0
        return out

    def edge(self, rst_n: int, pick: Pick, item: Item, write: tuple[int, int, int]) -> None:
        b = self.build
        if not rst_n:
            self.reset()
            return
        self.last_read = None
        if pick.valid and pick.item in (ITEM_LOOKUP, ITEM_PAIR, ITEM_READ):
            self.last_read = (pick.item, pick.seq, self.enable[pick.seq], self.gen[pick.seq], self.ram.get(pick.seq))
        if pick.valid and pick.item == ITEM_WRITE:
            self.ram[pick.seq] = (write[0] & mask(b.base_w), write[1] & mask(b.block_w + 1))
        if item.valid and item.item in (ITEM_SEQ, ITEM_WRITE):
            self.gen[item.seq] = (self.gen[item.seq] + 1) & mask(b.gen_w)
        if item.valid and item.item == ITEM_WRITE:
            self.enable[item.seq] = write[2]


class DirBench:
    def __init__(self, dut, rng: random.Random) -> None:
        self.dut = dut
        self.rng = rng
        self.build = Build.from_env()
        self.model = DirModel(self.build)
        self.pick = Pick()
        self.write = None
        self.checked_reads = 0
        self.wraps = 0

    async def start(self) -> None:
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        for name in ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb", "i_pprot", "i_busy",
                     "i_cmd_done", "i_read_done", "i_read", "i_events", "i_err_valid", "i_err_rec",
                     "i_outstanding", "i_dir_pick", "i_dir_item", "i_dir_write", "i_dir_fill_seq"):
            getattr(dut, name).value = 0
        dut.i_idle.value = 1
        dut.i_rst_n.value = 0
        await FallingEdge(dut.i_clk)
        for _ in range(2):
            await self.cycle(None, rst_n=0)

    def random_seq(self) -> int:
        top = mask(self.build.seq_w)
        return self.rng.choice([0, 1, top, self.rng.randrange(top + 1)])

    def random_write(self, in_range: bool = False) -> tuple[int, int, int]:
        """Outside a WRITE's cycles every field is random. A WRITE's own word
        is at the build's widths, as the register block gives it."""
        b = self.build
        base = self.rng.getrandbits(BASE_MAX_W)
        capacity = self.rng.getrandbits(CAPACITY_MAX_W)
        if in_range:
            base &= mask(b.base_w)
            capacity &= mask(b.block_w + 1)
        return base, capacity, self.rng.getrandbits(1)

    async def cycle(self, chosen, rst_n: int = 1) -> dict:
        """chosen is what the pick takes at the end of this cycle: None, a
        lookup sequence as ("lookup", seq), or an item as (item, seq)."""
        dut = self.dut
        rng = self.rng
        item = Item()
        next_pick = Pick()
        if chosen is not None and rst_n:
            kind, seq = chosen
            block = rng.randrange(1 << self.build.block_w)
            if kind == "lookup":
                next_pick = Pick(1, ITEM_LOOKUP, seq, block, rng.randrange(8), rng.randrange(16), rng.randrange(256))
            else:
                item = Item(1, kind, seq, block)
                next_pick = Pick(1, kind, seq, block, rng.randrange(8), rng.randrange(16), rng.randrange(256))
                if kind == ITEM_WRITE:
                    self.write = self.random_write(in_range=True)

        # i_write holds the WRITE from its item cycle through its read stage
        write_live = item.valid and item.item == ITEM_WRITE or self.pick.valid and self.pick.item == ITEM_WRITE
        write = self.write if write_live else self.random_write()
        fill_seq = self.random_seq()
        # An empty pick register or item bus carries random fields
        pick_word = self.pick.word() if self.pick.valid else rng.getrandbits(48)
        item_word = item.word() if item.valid else rng.getrandbits(33)
        dut.i_rst_n.value = rst_n
        dut.i_dir_pick.value = pick_word
        dut.i_dir_item.value = item_word
        dut.i_dir_write.value = dir_write_word(*write)
        dut.i_dir_fill_seq.value = fill_seq
        await ReadOnly()

        expected = self.model.expect(self.pick, item, fill_seq)
        for name in ("o_dir_wrap", "o_dir_fill_gen", "o_dir_read_done"):
            seen = int(getattr(dut, name).value)
            assert seen == expected[name], f"{name} is {seen}, the model gives {expected[name]}"
        if "read" in expected:
            seq, enable, gen, word = expected["read"]
            value = int(dut.o_dir_read.value)
            assert value & 0xF == gen, f"generation of sequence {seq} reads {value & 0xF}, expected {gen}"
            assert value >> 4 & 1 == enable, f"enable of sequence {seq} reads {value >> 4 & 1}, expected {enable}"
            if word is not None:
                assert value >> 5 == word[1] | word[0] << CAPACITY_MAX_W, f"RAM word of sequence {seq} differs"
                self.checked_reads += 1
        self.wraps += expected["o_dir_wrap"]
        self.model.edge(rst_n, self.pick, item, write)
        self.pick = next_pick if rst_n else Pick()
        await FallingEdge(dut.i_clk)
        return expected


@cocotb.test()
async def test_dir_random(dut):
    """Random picks and items, with resets, against the directory model."""
    bench = DirBench(dut, random.Random(21))
    await bench.start()
    rng = bench.rng
    items = [ITEM_PAIR, ITEM_SEQ, ITEM_ALL, ITEM_WRITE, ITEM_READ]
    for _ in range(20000):
        if rng.random() < 0.002:
            await bench.cycle(None, rst_n=0)
            continue
        roll = rng.random()
        if roll < 0.3:
            chosen = None
        elif roll < 0.7:
            chosen = ("lookup", bench.random_seq())
        else:
            chosen = (rng.choices(items, [1, 4, 1, 3, 2])[0], bench.random_seq())
        await bench.cycle(chosen)
    dut._log.info(f"directory: {bench.checked_reads} RAM words checked, {bench.wraps} wraps")
    assert bench.checked_reads > 1000
    assert bench.wraps > 20


@cocotb.test()
async def test_dir_generation_order(dut):
    """A lookup picked at the edge before a SEQ reads the old generation, one
    picked after it the new one, and the wrap is flagged on the step from the
    last generation."""
    bench = DirBench(dut, random.Random(22))
    await bench.start()
    b = bench.build
    seq = mask(b.seq_w)

    # The WRITE steps the generation to 1, and the lookup picked at the edge
    # before the SEQ reads it while the SEQ steps it to 2
    await bench.cycle((ITEM_WRITE, seq))
    await bench.cycle(("lookup", seq))
    await bench.cycle((ITEM_SEQ, seq))
    out = await bench.cycle(("lookup", seq))
    assert out["read"][2] == 1
    out = await bench.cycle(None)
    assert "read" not in out
    out = await bench.cycle(None)
    assert out["read"][2] == 2
    wraps = []
    for _ in range((1 << b.gen_w) - 1):
        wraps.append((await bench.cycle((ITEM_SEQ, seq)))["o_dir_wrap"])
    assert wraps == [0] * ((1 << b.gen_w) - 3) + [1, 0]
    out = await bench.cycle(("lookup", seq))
    await bench.cycle(None)
    out = await bench.cycle(None)
    assert out["read"][2] == 1


# Runner

COCOTB_TESTS = 9

BUILDS = [
    pytest.param(dict(num_ports=8, tag_w=8, seq_w=8, block_w=16, tlb_sets=64, tlb_ways=4, num_mshr=8, rsp_depth=8,
                      addr_w=40, gen_w=4), id="default"),
    pytest.param(dict(num_ports=1, tag_w=1, seq_w=4, block_w=8, tlb_sets=16, tlb_ways=2, num_mshr=2, rsp_depth=4,
                      addr_w=32, gen_w=2), id="smallest"),
    pytest.param(dict(num_ports=8, tag_w=16, seq_w=10, block_w=20, tlb_sets=256, tlb_ways=4, num_mshr=16,
                      rsp_depth=16, addr_w=48, gen_w=3), id="largest"),
]


@pytest.mark.parametrize("build", BUILDS)
def test_xlate_regs_unit(build: dict[str, int]) -> None:
    from cocotb_tools import runner as cocotb_runner
    from cocotb_tools.check_results import get_results

    # The machines are shared, so the C++ build stays at two jobs
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

    here = Path(__file__).resolve().parent
    build_root = Path(os.environ.get("TKV_UNIT_BUILD", REPO / "build" / "unit" / "xlate_regs"))
    name = "_".join(f"{key}{value}" for key, value in build.items())
    build_dir = build_root / name
    sources = ["tkv_pkg.sv", "tkv_xlate_pkg.sv", "models/fakeregfile_64x64.sv", "models/fakeregfile_128x64.sv",
               "tkv_ram.sv", "tkv_xlate_err_log.sv", "tkv_xlate_regs.sv", "tkv_xlate_dir.sv"]
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[REPO / "rtl" / source for source in sources] + [here / "tb_xlate_regs.sv"],
        hdl_toplevel="tb_xlate_regs",
        parameters={key.upper(): value for key, value in build.items()},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"],
        build_dir=build_dir,
        always=False,
    )
    sim.test(
        test_module="test_xlate_regs",
        hdl_toplevel="tb_xlate_regs",
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={"PYTHONPATH": str(here), **{f"TKV_XL_{key.upper()}": str(value) for key, value in build.items()}},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+23"],
        results_xml=str(build_dir / "results.xml"),
        seed=1,
    )
    total, failed = get_results(build_dir / "results.xml")
    assert total == COCOTB_TESTS, f"{total} cocotb tests ran, {COCOTB_TESTS} expected"
    assert failed == 0, f"{failed} cocotb tests failed"
